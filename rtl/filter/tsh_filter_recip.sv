module tsh_filter_recip
  import tsh_pkg::*;
  import tsh_filter_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [CTX_DEPTH-1:0] live,
    tsh_lut_if.reader lut,

    input logic     release_valid,
    input ctx_tag_t release_tag,

    output logic [CTX_DEPTH-1:0] ready,

    input  logic                         lookup_table,
    input  logic    [RHO_INDEX_BITS-1:0] lookup_index [LANES],
    output rho_t                         lookup_rho   [LANES],
    output coring_t                      lookup_coring[LANES]
);

  localparam int unsigned QUOTIENT_BITS = RHO_BITS;
  localparam int unsigned STEPS_PER_CLOCK = 2;
  localparam int unsigned STEP_CLOCKS = QUOTIENT_BITS / STEPS_PER_CLOCK;
  localparam int unsigned REMAINDER_BITS = NOISE_SIGMA_BITS + 1;
  localparam logic [NOISE_SIGMA_BITS-1:0] SATURATE_LIMIT = 12'd16;
  localparam logic [RHO_INDEX_BITS-1:0] LAST_INDEX = '1;

  typedef logic [NOISE_SIGMA_BITS-1:0] sigma_t;
  typedef logic [REMAINDER_BITS-1:0] remainder_t;

  // 2^20 / sigma step
  function automatic logic [REMAINDER_BITS:0] divide_step(input remainder_t remainder,
                                                          input sigma_t divisor);
    remainder_t doubled;
    logic [REMAINDER_BITS:0] step;
    doubled = remainder << 1;
    if (doubled >= remainder_t'(divisor)) begin
      step = {1'b1, doubled - remainder_t'(divisor)};
    end else begin
      step = {1'b0, doubled};
    end
    return step;
  endfunction

  // commits as rising live bits
  logic [CTX_DEPTH-1:0] live_seen;
  logic [CTX_DEPTH-1:0] rise;
  logic [CTX_DEPTH-1:0] fresh;
  logic [CTX_DEPTH-1:0] finished;
  logic [CTX_DEPTH-1:0] leaving;

  assign rise = live & ~live_seen;

  always_comb begin
    for (int tag = 0; tag < CTX_DEPTH; tag++) begin
      leaving[tag] = release_valid && release_tag == ctx_tag_t'(tag);
    end
  end

  // commits in order
  typedef enum logic [1:0] {
    RECIP_IDLE,
    RECIP_ADDRESS,
    RECIP_LOAD,
    RECIP_DIVIDE
  } recip_state_e;

  recip_state_e state;
  ctx_tag_t compute_tag;
  logic [RHO_INDEX_BITS-1:0] index;
  logic [$clog2(STEP_CLOCKS)-1:0] step;
  remainder_t remainder;
  logic [QUOTIENT_BITS-3:0] quotient;
  sigma_t divisor;
  logic saturate;
  logic start;
  logic skip;
  logic abort;
  logic entry_done;
  logic table_done;
  logic consume;
  sigma_t sigma_in;
  logic [REMAINDER_BITS:0] first_step;
  logic [REMAINDER_BITS:0] second_step;

  // a table is rewritten only after its last frame has left the filter
  logic [RHO_TABLES-1:0] table_held;
  ctx_tag_t table_owner[RHO_TABLES];
  logic compute_table;

  assign compute_table = compute_tag[0];

  // a frame that has left the filter is passed over, because waiting for it could stall
  // the divider behind a younger frame that waits for its own table
  assign skip = state == RECIP_IDLE && fresh[compute_tag] && finished[compute_tag];
  assign start = state == RECIP_IDLE && fresh[compute_tag] && !finished[compute_tag]
      && !table_held[compute_table];
  assign abort = state != RECIP_IDLE && (rise[compute_tag] || leaving[compute_tag]);
  assign entry_done = state == RECIP_DIVIDE && step == '1;
  assign table_done = entry_done && index == LAST_INDEX && !abort;
  assign consume = skip || abort || table_done;
  assign sigma_in = (lut.sigma == '0) ? sigma_t'(1) : lut.sigma;
  assign first_step = divide_step(remainder, divisor);
  assign second_step = divide_step(first_step[REMAINDER_BITS-1:0], divisor);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live_seen <= '0;
      fresh     <= '0;
      ready     <= '0;
      finished  <= '1;
    end else begin
      live_seen <= live;
      for (int tag = 0; tag < CTX_DEPTH; tag++) begin
        if (rise[tag]) begin
          fresh[tag]    <= 1'b1;
          ready[tag]    <= 1'b0;
          finished[tag] <= 1'b0;
        end else begin
          if (consume && compute_tag == ctx_tag_t'(tag)) begin
            fresh[tag] <= 1'b0;
          end
          if (table_done && compute_tag == ctx_tag_t'(tag)) begin
            ready[tag] <= 1'b1;
          end
          if (leaving[tag]) begin
            finished[tag] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int table_index = 0; table_index < RHO_TABLES; table_index++) begin
        table_held[table_index]  <= 1'b0;
        table_owner[table_index] <= '0;
      end
    end else begin
      for (int table_index = 0; table_index < RHO_TABLES; table_index++) begin
        if (table_done && compute_table == 1'(table_index)) begin
          table_held[table_index]  <= 1'b1;
          table_owner[table_index] <= compute_tag;
        end else if (release_valid && release_tag == table_owner[table_index]) begin
          table_held[table_index] <= 1'b0;
        end
      end
    end
  end

  // sigma read ahead
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state       <= RECIP_IDLE;
      compute_tag <= '0;
      index       <= '0;
      step        <= '0;
      lut.index   <= '0;
    end else begin
      if (consume) begin
        compute_tag <= compute_tag + 1'b1;
      end
      if (abort) begin
        state <= RECIP_IDLE;
      end else begin
        unique case (state)
          RECIP_IDLE: begin
            if (start) begin
              state     <= RECIP_ADDRESS;
              index     <= '0;
              lut.index <= '0;
            end
          end
          RECIP_ADDRESS: state <= RECIP_LOAD;
          RECIP_LOAD: begin
            state     <= RECIP_DIVIDE;
            step      <= '0;
            lut.index <= index + 1'b1;
          end
          default: begin
            step <= step + 1'b1;
            if (entry_done) begin
              index <= index + 1'b1;
              step  <= '0;
              if (index == LAST_INDEX) begin
                state <= RECIP_IDLE;
              end else begin
                lut.index <= index + RHO_INDEX_BITS'(2);
              end
            end
          end
        endcase
      end
    end
  end

  assign lut.tag = compute_tag;

  // next divisor on finish
  logic load;

  assign load = state == RECIP_LOAD || (entry_done && index != LAST_INDEX);

  always_ff @(posedge clk) begin
    if (load) begin
      divisor   <= sigma_in;
      saturate  <= sigma_in <= SATURATE_LIMIT;
      remainder <= remainder_t'(SATURATE_LIMIT);
      quotient  <= '0;
    end else if (state == RECIP_DIVIDE) begin
      remainder <= second_step[REMAINDER_BITS-1:0];
      quotient <= {
        quotient[QUOTIENT_BITS-5:0], first_step[REMAINDER_BITS], second_step[REMAINDER_BITS]
      };
    end
  end

  // tables by tag parity, with half of sigma for the half-pel coring
  rho_t [RHO_TABLES-1:0][RHO_ENTRIES-1:0] table_rho;
  coring_t [RHO_TABLES-1:0][RHO_ENTRIES-1:0] table_coring;
  rho_t result;

  assign result = saturate ? '1
      : {quotient[QUOTIENT_BITS-3:0], first_step[REMAINDER_BITS], second_step[REMAINDER_BITS]};

  always_ff @(posedge clk) begin
    if (entry_done) begin
      table_rho[compute_table][index] <= result;
      table_coring[compute_table][index] <= coring_t'(divisor >> CORING_SHIFT);
    end
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lookup_rho[lane] = table_rho[lookup_table][lookup_index[lane]];
      lookup_coring[lane] = table_coring[lookup_table][lookup_index[lane]];
    end
  end

endmodule
