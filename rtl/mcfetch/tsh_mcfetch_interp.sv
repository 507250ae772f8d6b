module tsh_mcfetch_interp
  import tsh_pkg::*;
  import tsh_mcfetch_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                    job_valid,
    input  job_t                    job,
    input  logic [JOB_PTR_BITS-1:0] job_index,
    output logic                    job_take,

    input  logic                   luma_valid,
    input  logic [REGION_BITS-1:0] luma_data,
    input  logic                   luma_error,
    input  logic                   chroma_valid,
    input  logic [REGION_BITS-1:0] chroma_data,
    input  logic                   chroma_error,
    output logic                   response_pop,

    output logic                    finish,
    output logic [JOB_PTR_BITS-1:0] finish_index,
    output logic                    finish_error,

    output logic        store_we,
    output store_addr_t store_waddr,
    output pred_row_t   store_wdata,

    output logic                    emit_push,
    output emit_t                   emit_entry,
    input  logic  [STORE_SLOTS-1:0] slot_release
);

  localparam int unsigned SEAM_WIDTH = BLOCK_WIDTH;

  typedef logic [REGION_WIDTH-1:0][SAMPLE_BITS-1:0] region_row_t;
  typedef logic [INTERPOLATED_COLUMNS-1:0][LUMA_HORIZONTAL_BITS-1:0] luma_horizontal_t;
  typedef logic [INTERPOLATED_COLUMNS-1:0][CHROMA_HORIZONTAL_BITS-1:0] chroma_horizontal_t;
  typedef logic [INTERPOLATED_COLUMNS-1:0][SAMPLE_BITS-1:0] pred_samples_t;
  typedef logic [SEAM_WIDTH-1:0][SAMPLE_BITS-1:0] seam_row_t;
  typedef logic [SEAM_COLUMNS-1:0][SAMPLE_BITS-1:0] left_row_t;

  typedef struct packed {
    read_kind_e              kind;
    logic                    produce;
    logic [3:0]              out_row;
    logic                    above_blend;
    logic                    left_usable;
    block_seq_t              seq;
    store_slot_t             slot;
    logic                    has_pred;
    logic                    fallback;
    logic                    last;
    logic                    error;
    logic [JOB_PTR_BITS-1:0] index;
  } row_ctrl_t;

  function automatic logic zero_read(input read_kind_e kind);
    return kind == READ_ZERO0 || kind == READ_ZERO1;
  endfunction

  // chroma weights (4 - g) and g on samples two apart
  function automatic logic [CHROMA_HORIZONTAL_BITS-1:0] chroma_horizontal(
      input sample_t near, input sample_t far, input logic [1:0] g);
    logic [CHROMA_HORIZONTAL_BITS-1:0] near_wide;
    logic [CHROMA_HORIZONTAL_BITS-1:0] far_wide;
    logic [CHROMA_HORIZONTAL_BITS-1:0] result;
    near_wide = CHROMA_HORIZONTAL_BITS'(near);
    far_wide  = CHROMA_HORIZONTAL_BITS'(far);
    unique case (g)
      2'd0: result = near_wide << 2;
      2'd1: result = (near_wide << 1) + near_wide + far_wide;
      2'd2: result = (near_wide << 1) + (far_wide << 1);
      default: result = near_wide + (far_wide << 1) + far_wide;
    endcase
    return result;
  endfunction

  // seam blend: 4P, 3P plus one neighbour, or 2P plus both, rounded
  function automatic sample_t blend(input sample_t own, input sample_t above, input sample_t left,
                                    input logic top_on, input logic left_on);
    logic [SAMPLE_BITS+2:0] own_wide;
    logic [SAMPLE_BITS+2:0] sum;
    own_wide = (SAMPLE_BITS + 3)'(own);
    sum = (own_wide << 1) + (SAMPLE_BITS + 3)'(2);
    sum = sum + (top_on ? (SAMPLE_BITS + 3)'(above) : own_wide);
    sum = sum + (left_on ? (SAMPLE_BITS + 3)'(left) : own_wide);
    return sample_t'(sum >> 2);
  endfunction

  function automatic store_addr_t store_address(input store_slot_t slot, input logic zero,
                                                input logic [3:0] row);
    store_addr_t base;
    base = (slot != '0) ? store_addr_t'(STORE_ROWS) : '0;
    return base + (zero ? store_addr_t'(PRED_ROWS) : '0) + store_addr_t'(row);
  endfunction

  // job in progress
  logic active;
  // position unused here
  /* verilator lint_off UNUSEDSIGNAL */
  job_t current;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [JOB_PTR_BITS-1:0] current_index;
  read_kind_e kind;
  logic [2:0] row;
  store_slot_t slot;
  logic error_seen;
  logic [STORE_SLOTS-1:0] slot_busy;
  store_slot_t free_slot;
  logic slot_free;
  logic issue;
  logic row_last;
  logic job_last;
  logic error_now;
  mv_t vector;

  assign slot_free = !(&slot_busy);
  assign free_slot = slot_busy[0] ? store_slot_t'(1) : '0;
  assign job_take = job_valid && !active && (slot_free || !has_pred(job.reads, job.mode));
  assign issue = active && luma_valid && chroma_valid;
  assign row_last = row == read_rows(kind) - 1'b1;
  assign response_pop = issue && row_last;
  assign job_last = response_pop && last_read(current.mode, kind);
  assign error_now = error_seen || luma_error || chroma_error;
  assign vector = (kind == READ_SEAM) ? current.mv_above : current.record.mv;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active     <= 1'b0;
      kind       <= READ_SEAM;
      row        <= '0;
      error_seen <= 1'b0;
    end else if (job_take) begin
      active     <= 1'b1;
      kind       <= first_read(job.above_usable);
      row        <= '0;
      error_seen <= 1'b0;
    end else if (issue) begin
      row <= row_last ? '0 : row + 1'b1;
      if (row_last) begin
        kind       <= next_read(kind);
        error_seen <= error_now;
      end
      if (job_last) begin
        active <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (job_take) begin
      current       <= job;
      current_index <= job_index;
      slot          <= free_slot;
    end
  end

  // stage 1: region rows
  logic s1_valid;
  row_ctrl_t s1_ctrl;
  logic s1_half_x;
  logic s1_half_y;
  logic [1:0] s1_chroma_phase;
  region_row_t s1_luma;
  region_row_t s1_chroma;
  row_ctrl_t issue_ctrl;

  always_comb begin
    issue_ctrl = '{
        kind: kind,
        produce: 1'b1,
        out_row: 4'(row),
        above_blend: current.above_usable,
        left_usable: current.left_usable,
        seq: current.seq,
        slot: slot,
        has_pred: has_pred(current.reads, current.mode),
        fallback: current.mode == MODE_FALLBACK,
        last: job_last,
        error: error_now,
        index: current_index
    };
    unique case (kind)
      READ_SEAM, READ_OWN0: begin
        issue_ctrl.produce = row != '0;
        issue_ctrl.out_row = 4'(row) - 1'b1;
      end
      READ_OWN1: issue_ctrl.out_row = 4'(row) + 4'(REGION_HEIGHT - 1);
      READ_ZERO1: issue_ctrl.out_row = 4'(row) + 4'(REGION_HEIGHT);
      default: ;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= issue;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      s1_ctrl         <= issue_ctrl;
      s1_half_x       <= vector.x[0];
      s1_half_y       <= vector.y[0];
      s1_chroma_phase <= vector.x[1:0];
      s1_luma         <= region_row_t'(luma_data[row*REGION_ROW_BITS+:REGION_ROW_BITS]);
      s1_chroma       <= region_row_t'(chroma_data[row*REGION_ROW_BITS+:REGION_ROW_BITS]);
    end
  end

  // stage 2: horizontal taps
  logic s2_valid;
  row_ctrl_t s2_ctrl;
  logic s2_half_y;
  luma_horizontal_t horizontal_luma_new;
  luma_horizontal_t horizontal_luma_old;
  chroma_horizontal_t horizontal_chroma_new;
  chroma_horizontal_t horizontal_chroma_old;
  luma_horizontal_t horizontal_luma;
  chroma_horizontal_t horizontal_chroma;

  always_comb begin
    for (int column = 0; column < INTERPOLATED_COLUMNS; column++) begin
      if (zero_read(s1_ctrl.kind)) begin
        horizontal_luma[column]   = LUMA_HORIZONTAL_BITS'(s1_luma[column]);
        horizontal_chroma[column] = CHROMA_HORIZONTAL_BITS'(s1_chroma[column]);
      end else begin
        horizontal_luma[column] = s1_half_x
            ? LUMA_HORIZONTAL_BITS'(s1_luma[column]) + LUMA_HORIZONTAL_BITS'(s1_luma[column+1])
            : LUMA_HORIZONTAL_BITS'(s1_luma[column]) << 1;
        horizontal_chroma[column] =
            chroma_horizontal(s1_chroma[column], s1_chroma[column+2], s1_chroma_phase);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      s2_ctrl               <= s1_ctrl;
      s2_half_y             <= s1_half_y;
      horizontal_luma_new   <= horizontal_luma;
      horizontal_chroma_new <= horizontal_chroma;
      horizontal_luma_old   <= horizontal_luma_new;
      horizontal_chroma_old <= horizontal_chroma_new;
    end
  end

  // stage 3: vertical taps
  logic s3_valid;
  row_ctrl_t s3_ctrl;
  pred_samples_t pred_luma;
  pred_samples_t pred_chroma;
  pred_samples_t pred_luma_next;
  pred_samples_t pred_chroma_next;

  always_comb begin
    for (int column = 0; column < INTERPOLATED_COLUMNS; column++) begin
      logic [  LUMA_HORIZONTAL_BITS:0] luma_sum;
      logic [CHROMA_HORIZONTAL_BITS:0] chroma_sum;
      if (s2_half_y) begin
        luma_sum = (LUMA_HORIZONTAL_BITS + 1)'(horizontal_luma_old[column]) + horizontal_luma_new[column]
            + (LUMA_HORIZONTAL_BITS + 1)'(2);
        chroma_sum = (CHROMA_HORIZONTAL_BITS + 1)'(horizontal_chroma_old[column]) + horizontal_chroma_new[column]
            + (CHROMA_HORIZONTAL_BITS + 1)'(4);
        pred_luma_next[column] = sample_t'(luma_sum >> 2);
        pred_chroma_next[column] = sample_t'(chroma_sum >> 3);
      end else begin
        luma_sum = (LUMA_HORIZONTAL_BITS + 1)'(horizontal_luma_old[column]) + 1'b1;
        chroma_sum = (CHROMA_HORIZONTAL_BITS + 1)'(horizontal_chroma_old[column]) + (CHROMA_HORIZONTAL_BITS + 1)'(2);
        pred_luma_next[column] = sample_t'(luma_sum >> 1);
        pred_chroma_next[column] = sample_t'(chroma_sum >> 2);
      end
      if (zero_read(s2_ctrl.kind)) begin
        pred_luma_next[column]   = sample_t'(horizontal_luma_new[column]);
        pred_chroma_next[column] = sample_t'(horizontal_chroma_new[column]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s3_valid <= 1'b0;
    end else begin
      s3_valid <= s2_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid) begin
      s3_ctrl <= s2_ctrl;
      pred_luma <= pred_luma_next;
      pred_chroma <= pred_chroma_next;
    end
  end

  // stage 4: seams, store write
  seam_row_t seam_luma[SEAM_ROWS];
  seam_row_t seam_chroma[SEAM_ROWS];
  left_row_t left_luma[BLOCK_HEIGHT];
  left_row_t left_chroma[BLOCK_HEIGHT];
  logic left_ok;
  block_seq_t left_seq;
  logic own_row;
  logic top_on;
  logic left_on;
  pixel_t [PRED_WIDTH-1:0] row_pixels;

  assign own_row = s3_ctrl.kind == READ_OWN0 || s3_ctrl.kind == READ_OWN1;
  assign top_on = s3_ctrl.above_blend && s3_ctrl.out_row < 4'(SEAM_ROWS);
  assign left_on = s3_ctrl.left_usable && left_ok && left_seq + 1'b1 == s3_ctrl.seq
      && s3_ctrl.out_row < 4'(BLOCK_HEIGHT);

  always_comb begin
    for (int column = 0; column < PRED_WIDTH; column++) begin
      logic left_column;
      left_column = left_on && column < SEAM_COLUMNS;
      row_pixels[column] = '{c: pred_chroma[column], y: pred_luma[column]};
      if (own_row && column < BLOCK_WIDTH) begin
        row_pixels[column].y = blend(
          pred_luma[column],
          seam_luma[s3_ctrl.out_row[0]][column],
          left_luma[s3_ctrl.out_row[2:0]][column%SEAM_COLUMNS],
          top_on,
          left_column
        );
        row_pixels[column].c = blend(
          pred_chroma[column],
          seam_chroma[s3_ctrl.out_row[0]][column],
          left_chroma[s3_ctrl.out_row[2:0]][column%SEAM_COLUMNS],
          top_on,
          left_column
        );
      end
    end
  end

  assign store_we = s3_valid && s3_ctrl.produce && s3_ctrl.has_pred && s3_ctrl.kind != READ_SEAM;
  assign store_waddr = store_address(s3_ctrl.slot, zero_read(s3_ctrl.kind), s3_ctrl.out_row);
  assign store_wdata = pred_row_t'(row_pixels);

  always_ff @(posedge clk) begin
    if (s3_valid && s3_ctrl.produce) begin
      if (s3_ctrl.kind == READ_SEAM) begin
        for (int column = 0; column < SEAM_WIDTH; column++) begin
          seam_luma[s3_ctrl.out_row[0]][column]   <= pred_luma[column];
          seam_chroma[s3_ctrl.out_row[0]][column] <= pred_chroma[column];
        end
      end
      if (own_row && s3_ctrl.out_row < 4'(BLOCK_HEIGHT)) begin
        for (int column = 0; column < SEAM_COLUMNS; column++) begin
          left_luma[s3_ctrl.out_row[2:0]][column]   <= pred_luma[BLOCK_WIDTH+column];
          left_chroma[s3_ctrl.out_row[2:0]][column] <= pred_chroma[BLOCK_WIDTH+column];
        end
      end
    end
  end

  // completion
  logic error_release;

  assign finish = s3_valid && s3_ctrl.last;
  assign finish_index = s3_ctrl.index;
  assign finish_error = s3_ctrl.error;
  assign emit_push = finish && s3_ctrl.has_pred && !s3_ctrl.error;
  assign emit_entry = '{slot: s3_ctrl.slot, seq: s3_ctrl.seq, fallback: s3_ctrl.fallback};
  assign error_release = finish && s3_ctrl.has_pred && s3_ctrl.error;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      left_ok   <= 1'b0;
      left_seq  <= '0;
      slot_busy <= '0;
    end else begin
      if (finish) begin
        left_ok  <= s3_ctrl.has_pred && !s3_ctrl.error;
        left_seq <= s3_ctrl.seq;
      end
      for (int index = 0; index < STORE_SLOTS; index++) begin
        if (job_take && has_pred(job.reads, job.mode) && free_slot == store_slot_t'(index)) begin
          slot_busy[index] <= 1'b1;
        end else if (slot_release[index]
            || (error_release && s3_ctrl.slot == store_slot_t'(index))) begin
          slot_busy[index] <= 1'b0;
        end
      end
    end
  end

endmodule
