module tsh_apb_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [11:0] paddr,
    input logic [31:0] pwdata,
    input logic [ 3:0] pstrb,
    input logic [ 2:0] pprot,
    input logic        pready,
    input logic [31:0] prdata,
    input logic        pslverr,
    input logic        irq
);

  logic access;
  logic done;

  assign access = psel && penable;
  assign done   = access && pready;

  // requester
  request_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {psel, penable}
  ) && (!psel || !$isunknown(
      {pwrite, paddr, pwdata, pstrb, pprot}
  )))
  else $error("apb: unknown request");

  enable_in_select :
  assert property (@(posedge clk) disable iff (!rst_n) penable |-> psel)
  else $error("apb: penable without psel");

  setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> access && $stable(
      {pwrite, paddr, pwdata, pstrb, pprot}
  ))
  else $error("apb: setup phase not followed by a stable access phase");

  access_held :
  assert property (@(posedge clk) disable iff (!rst_n) access && !pready |=> access && $stable(
      {pwrite, paddr, pwdata, pstrb, pprot}
  ))
  else $error("apb: access phase changed before pready");

  enable_drops :
  assert property (@(posedge clk) disable iff (!rst_n) done |=> !penable)
  else $error("apb: penable still high after the transfer");

  read_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !pwrite |-> pstrb == '0)
  else $error("apb: pstrb set on a read");

  // completer
  no_wait_states :
  assert property (@(posedge clk) disable iff (!rst_n) access |-> pready === 1'b1)
  else $error("apb: pready low or unknown in the access phase");

  response_known :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> !$isunknown(
      pslverr
  ) && (pwrite || !$isunknown(
      prdata
  )))
  else $error("apb: unknown pslverr or prdata at the end of a transfer");

  error_reads_zero :
  assert property (@(posedge clk) disable iff (!rst_n) done && !pwrite && pslverr |-> prdata == '0)
  else $error("apb: errored read returned %h", prdata);

  irq_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(irq))
  else $error("apb: unknown irq");

  irq_reset :
  assert property (@(posedge clk) !rst_n |=> !irq)
  else $error("apb: irq high in the clock after reset");

endmodule
