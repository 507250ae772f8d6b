package tsh_job_pkg;

  import tsh_pkg::*;

  // block job from the matcher to the statistics and the MC fetch
  typedef struct packed {
    block_seq_t    seq;
    block_mode_e   mode;
    block_record_t record;
    logic [3:0]    lines;
    logic          last_row;
    logic          row_end;
    logic          frame_end;
    logic          reads;
    mv_t           mv_above;
    logic          above_usable;
    logic          left_usable;
  } job_t;

endpackage
