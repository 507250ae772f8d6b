module tsh_tb_watchdog (
    input logic clk,
    input logic rst_n,
    input logic s_tvalid,
    input logic s_tready,
    input logic m_tvalid,
    input logic m_tready
);
  import tsh_tb_pkg::*;

  longint timeout_cycles = 4_000_000;
  longint stall_limit = 200_000;
  longint stalled = 0;

  initial begin
    void'($value$plusargs("TIMEOUT_CYCLES=%d", timeout_cycles));
    void'($value$plusargs("STALL_CYCLES=%d", stall_limit));
  end

  always @(posedge clk) begin
    if (tsh_tb_error_count() != 0) begin
      tb_fail($sformatf("%0d simulator errors, the first is printed above", tsh_tb_error_count()));
    end
    if (longint'(cycle) > timeout_cycles) begin
      tb_fail($sformatf("watchdog: %0d clocks without an end of test", timeout_cycles));
    end
    if (!rst_n || (m_tvalid && m_tready) || (s_tvalid && s_tready) || !s_tvalid) stalled = 0;
    else stalled++;
    if (stalled > stall_limit) begin
      tb_fail($sformatf("watchdog: input held off and no output beat for %0d clocks", stall_limit));
    end
  end

endmodule
