module tsh_tb_apb (
    input  logic        clk,
    input  logic        rst_n,
    output logic        psel,
    output logic        penable,
    output logic        pwrite,
    output logic [11:0] paddr,
    output logic [31:0] pwdata,
    output logic [ 3:0] pstrb,
    output logic [ 2:0] pprot,
    input  logic        pready,
    input  logic [31:0] prdata,
    input  logic        pslverr
);
  import tsh_pkg::*;
  import tsh_tb_pkg::*;

  localparam int unsigned READY_LIMIT = 16;

  typedef struct packed {
    logic write;
    logic [11:0] addr;
    logic [31:0] data;
    logic [3:0] strb;
  } request_t;

  typedef struct packed {
    logic error;
    logic [31:0] data;
  } response_t;

  // one server process, so that callers stay small once Verilator inlines them
  mailbox #(request_t) requests = new();
  mailbox #(response_t) responses = new();
  int idle_max = 0;
  longint writes_done = 0;
  longint reads_done = 0;

  // callers in several processes queue for their turn, so that each gets its own response
  // and a caller in a loop cannot keep the others out
  int unsigned next_turn = 0;
  int unsigned serving = 0;

  initial begin
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = '0;
    pwdata  = '0;
    pstrb   = '0;
    pprot   = '0;
  end

  function automatic bit mapped(input logic [11:0] addr);
    if (addr[1:0] != 2'b00) return 1'b0;
    if (addr <= REG_SCENE) return 1'b1;
    if (addr >= REG_STATUS && addr <= REG_PEAK_LATE) return 1'b1;
    if (addr >= REG_REF_BASE0_LO && addr <= REG_VEC_BASE_HI) return 1'b1;
    if (addr >= REG_NOISE_LUT && addr < REG_HIST + 12'h400) return 1'b1;
    return 1'b0;
  endfunction

  // drive on the falling edge and sample on the rising one, so that no update races the DUT
  task automatic transfer(input bit write, input logic [11:0] addr, input logic [31:0] data,
                          input logic [3:0] strb, output logic [31:0] rdata, output bit error);
    int waited;
    @(negedge clk);
    if (idle_max > 0) repeat (urandom_between(0, idle_max)) @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = write ? data : 32'(hash32(32'(addr), 32'(cycle), 7));
    pstrb = write ? strb : 4'h0;
    pprot = 3'b000;
    @(negedge clk);
    penable = 1'b1;
    waited  = 0;
    forever begin
      @(posedge clk);
      if (pready || !rst_n) break;
      if (++waited > READY_LIMIT) begin
        tb_fail($sformatf("apb: pready low for %0d clocks at 0x%03h", waited, addr));
      end
    end
    rdata = prdata;
    error = pslverr;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    if (write) writes_done++;
    else reads_done++;
    if (rst_n && error != !mapped(addr)) begin
      tb_fail($sformatf("apb: pslverr %0d on a %s of 0x%03h", error, write ? "write" : "read", addr
              ));
    end
  endtask

  initial begin
    forever begin
      request_t request;
      response_t response;
      logic [31:0] rdata;
      bit error;
      requests.get(request);
      transfer(request.write, request.addr, request.data, request.strb, rdata, error);
      if (rst_n && !request.write && error && rdata != 0) begin
        tb_fail($sformatf("apb: errored read of 0x%03h returned 0x%08h", request.addr, rdata));
      end
      response.error = error;
      response.data  = rdata;
      responses.put(response);
    end
  end

  task automatic take_turn();
    int unsigned turn;
    turn = next_turn++;
    while (serving != turn) @(posedge clk);
  endtask

  task automatic write(input logic [11:0] addr, input logic [31:0] data,
                       input logic [3:0] strb = 4'hf);
    response_t response;
    take_turn();
    requests.put({1'b1, addr, data, strb});
    responses.get(response);
    serving++;
  endtask

  task automatic read(input logic [11:0] addr, output logic [31:0] data);
    response_t response;
    take_turn();
    requests.put({1'b0, addr, 32'h0, 4'h0});
    responses.get(response);
    data = response.data;
    serving++;
  endtask

endmodule
