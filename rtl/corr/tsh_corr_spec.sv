module tsh_corr_spec
  import tsh_pkg::*;
  import tsh_corr_pkg::*;
(
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  corr_read_job_t                            load_job,
    input  logic                                      load_job_valid,
    output logic                                      load_job_done,
    output logic                                      load_error,
    input  corr_read_job_t                            write_job,
    input  logic                                      write_job_valid,
    output logic                                      write_job_done,
    input  logic                                      product_done,
           tsh_axi_rd_if.client                       rd,
           tsh_axi_wr_if.client                       wr,
    output logic                                      load_we,
    output logic                [STAGE_ADDR_BITS-1:0] load_waddr,
    output axi_data_t                                 load_wdata,
    output logic                                      write_re,
    output logic                [STAGE_ADDR_BITS-1:0] write_raddr,
    input  axi_data_t                                 write_rdata,
    output logic                                      read_error,
    output logic                                      write_error,
    output logic                [     POINT_BITS-1:0] write_error_window,
    output logic                                      write_error_parity
);

  localparam int unsigned SLOTS = 2;
  localparam int unsigned BURST_BEATS = AXI_MAX_BURST;
  localparam int unsigned BURSTS = STAGE_WORDS / BURST_BEATS;
  localparam int unsigned BEAT_INDEX_BITS = $clog2(BURST_BEATS);
  localparam int unsigned BURST_BITS = $clog2(BURSTS);
  localparam int unsigned COUNT_BITS = STAGE_ADDR_BITS + 1;
  localparam int unsigned BURST_BYTE_BITS = $clog2(BURST_BEATS * AXI_BEAT_BYTES);
  localparam int unsigned SKID_DEPTH = 2;
  localparam int unsigned ANSWER_DEPTH = 8;
  localparam int unsigned JOB_COUNT_BITS = 2;
  localparam axi_len_t BURST_LEN = axi_len_t'(BURST_BEATS - 1);
  localparam logic [COUNT_BITS-1:0] ALL_WORDS = COUNT_BITS'(STAGE_WORDS);

  typedef logic [COUNT_BITS-1:0] count_t;
  typedef logic [JOB_COUNT_BITS-1:0] job_count_t;

  typedef struct packed {
    logic [POINT_BITS-1:0] window;
    logic parity;
  } answer_t;

  // writer
  logic                                    write_active;
  logic                                    write_start;
  logic       [                       1:0] written_ready;
  count_t                                  read_count;
  count_t                                  sent_count;
  logic       [              BURST_BITS:0] address_count;
  logic                                    skid_push;
  logic                                    skid_empty;
  logic                                    aw_fire;
  logic                                    w_fire;
  logic                                    answer_full;
  answer_t                                 answer_head;
  logic                                    answer_empty;
  job_count_t                              writes_done;

  // loader
  job_count_t                              loads_done;
  logic       [              BURST_BITS:0] load_issued;
  logic       [              BURST_BITS:0] load_landed;
  logic                                    load_slot;
  logic       [                 SLOTS-1:0] slot_busy;
  logic       [            BURST_BITS-1:0] slot_burst    [SLOTS];
  logic       [       BEAT_INDEX_BITS-1:0] slot_beat     [SLOTS];
  logic                                    beat_slot;
  logic                                    load_free;
  logic                                    load_wait;
  logic                                    ar_fire;
  logic                                    load_errored;

  // unused flags and framing
  // verilator lint_off UNUSEDSIGNAL
  logic                                    skid_full;
  logic       [  $clog2(SKID_DEPTH+1)-1:0] skid_count;
  logic       [$clog2(ANSWER_DEPTH+1)-1:0] answer_count;
  rd_tag_t                                 r_tag_unused;
  logic                                    r_last_unused;
  // verilator lint_on UNUSEDSIGNAL

  assign r_tag_unused  = rd.r_tag;
  assign r_last_unused = rd.r_last;

  // spectrum write-out in row order
  assign write_start   = !write_active && write_job_valid && written_ready != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written_ready <= '0;
    end else if (product_done && !write_start) begin
      written_ready <= written_ready + 1'b1;
    end else if (!product_done && write_start) begin
      written_ready <= written_ready - 1'b1;
    end
  end

  assign write_re = write_active && read_count != ALL_WORDS &&
      read_count - sent_count < count_t'(SKID_DEPTH);
  assign write_raddr = STAGE_ADDR_BITS'(read_count);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      skid_push <= 1'b0;
    end else begin
      skid_push <= write_re;
    end
  end

  tsh_fifo #(
      .DEPTH(SKID_DEPTH),
      .WIDTH(AXI_DATA_BITS)
  ) u_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (skid_push),
      .push_data(write_rdata),
      .full     (skid_full),
      .pop      (w_fire),
      .pop_data (wr.w_data),
      .empty    (skid_empty),
      .count    (skid_count)
  );

  assign wr.aw_valid = write_active && address_count != (BURST_BITS + 1)'(BURSTS) &&
      address_count <= (BURST_BITS + 1)'(sent_count >> BEAT_INDEX_BITS) + 1'b1 && !answer_full;
  assign wr.aw_addr = write_job.addr + addr_t'({address_count, BURST_BYTE_BITS'(0)});
  assign wr.aw_len = BURST_LEN;
  assign aw_fire = wr.aw_valid && wr.aw_ready;

  assign wr.w_valid = !skid_empty && (BURST_BITS + 1)'(sent_count >> BEAT_INDEX_BITS) < address_count;
  assign wr.w_strb = '1;
  assign wr.w_last = sent_count[BEAT_INDEX_BITS-1:0] == '1;
  assign w_fire = wr.w_valid && wr.w_ready;
  assign write_job_done = w_fire && sent_count == ALL_WORDS - 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_active <= 1'b0;
      read_count <= '0;
      sent_count <= '0;
      address_count <= '0;
      writes_done <= '0;
    end else begin
      if (write_start) begin
        write_active <= 1'b1;
        read_count <= '0;
        sent_count <= '0;
        address_count <= '0;
      end else begin
        if (write_re) begin
          read_count <= read_count + 1'b1;
        end
        if (w_fire) begin
          sent_count <= sent_count + 1'b1;
        end
        if (aw_fire) begin
          address_count <= address_count + 1'b1;
        end
      end
      if (write_re && read_count == ALL_WORDS - 1'b1) begin
        writes_done <= writes_done + 1'b1;
      end
      if (write_job_done) begin
        write_active <= 1'b0;
      end
    end
  end

  // responses come back in order
  tsh_fifo #(
      .DEPTH(ANSWER_DEPTH),
      .WIDTH($bits(answer_t))
  ) u_answers (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (aw_fire),
      .push_data({write_job.job.row, write_job.job.col, write_job.job.parity}),
      .full     (answer_full),
      .pop      (wr.b_valid && !answer_empty),
      .pop_data (answer_head),
      .empty    (answer_empty),
      .count    (answer_count)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_error <= 1'b0;
      write_error_window <= '0;
      write_error_parity <= 1'b0;
    end else begin
      write_error <= wr.b_valid && wr.b_resp != AXI_RESP_OKAY;
      write_error_window <= answer_head.window;
      write_error_parity <= answer_head.parity;
    end
  end

  // a burst lands only on staging words that the previous write-out has read
  assign load_free = writes_done == loads_done ||
      (writes_done + 1'b1 == loads_done && write_active &&
       read_count >= count_t'({load_issued, BEAT_INDEX_BITS'(0)}) + count_t'(BURST_BEATS));
  assign load_wait = load_job_valid && !load_job.job.correlate;

  assign rd.ar_valid = load_job_valid && load_job.job.correlate &&
      load_issued != (BURST_BITS + 1)'(BURSTS) && !slot_busy[load_slot] && load_free;
  assign rd.ar_addr = load_job.addr + addr_t'({load_issued, BURST_BYTE_BITS'(0)});
  assign rd.ar_len = BURST_LEN;
  assign rd.ar_tag = rd_tag_t'(load_slot);
  assign ar_fire = rd.ar_valid && rd.ar_ready;

  assign beat_slot = rd.r_tag[0];
  assign load_we = rd.r_valid;
  assign load_waddr = {slot_burst[beat_slot], slot_beat[beat_slot]};
  assign load_wdata = rd.r_data;

  assign load_job_done = load_job_valid &&
      (load_job.job.correlate ? load_landed == (BURST_BITS + 1)'(BURSTS) :
                                 load_wait && writes_done == loads_done);
  assign load_error = load_errored;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loads_done <= '0;
      load_issued <= '0;
      load_landed <= '0;
      load_slot <= 1'b0;
      slot_busy <= '0;
      load_errored <= 1'b0;
      read_error <= 1'b0;
      for (int i = 0; i < SLOTS; i++) begin
        slot_burst[i] <= '0;
        slot_beat[i]  <= '0;
      end
    end else begin
      read_error <= rd.r_valid && rd.r_resp != AXI_RESP_OKAY;
      if (ar_fire) begin
        load_issued <= load_issued + 1'b1;
        load_slot <= !load_slot;
        slot_busy[load_slot] <= 1'b1;
        slot_burst[load_slot] <= BURST_BITS'(load_issued);
        slot_beat[load_slot] <= '0;
      end
      if (rd.r_valid) begin
        slot_beat[beat_slot] <= slot_beat[beat_slot] + 1'b1;
        if (rd.r_resp != AXI_RESP_OKAY) begin
          load_errored <= 1'b1;
        end
        if (slot_beat[beat_slot] == '1) begin
          slot_busy[beat_slot] <= 1'b0;
          load_landed <= load_landed + 1'b1;
        end
      end
      if (load_job_done) begin
        loads_done   <= loads_done + 1'b1;
        load_issued  <= '0;
        load_landed  <= '0;
        load_errored <= 1'b0;
      end
    end
  end

endmodule
