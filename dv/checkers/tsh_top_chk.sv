module tsh_top_chk
  import tsh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input events_t ingress_events,
    input events_t writer_events,
    input events_t corr_events,
    input events_t top_events
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  localparam int unsigned SOURCES = 4;
  localparam int unsigned INGRESS = 0;
  localparam int unsigned WRITER = 1;
  localparam int unsigned CORRELATION = 2;
  localparam int unsigned TOP = 3;
  localparam string NAMES[SOURCES] = '{"ingress", "writer", "correlation", "top"};

  // fields each source owns
  localparam events_t INGRESS_FIELDS = '{
      short_line: 1'b1,
      long_line: 1'b1,
      short_frame: 1'b1,
      long_frame: 1'b1,
      default: 1'b0
  };
  localparam events_t WRITER_FIELDS = '{frame_done: 1'b1, write_error: 1'b1, default: 1'b0};
  localparam events_t CORRELATION_FIELDS = '{
      aux_read_error: 1'b1,
      write_error: 1'b1,
      default: 1'b0
  };
  localparam events_t TOP_FIELDS = '{
      scene_cut: 1'b1,
      error_table_full: 1'b1,
      peak_late: 1'b1,
      write_error: 1'b1,
      aux_read_error: 1'b1,
      ref_read_error: 1'b1,
      default: 1'b0
  };

  localparam events_t OWNED[SOURCES] = '{
      INGRESS_FIELDS,
      WRITER_FIELDS,
      CORRELATION_FIELDS,
      TOP_FIELDS
  };

  events_t driven[SOURCES];

  always_comb begin
    driven[INGRESS] = ingress_events;
    driven[WRITER] = writer_events;
    driven[CORRELATION] = corr_events;
    driven[TOP] = top_events;
  end

  // A field may have more than one owner (write_error, aux_read_error), so only
  // the fields of another source that this source does not own must stay zero.
  for (genvar driver = 0; driver < SOURCES; driver++) begin : g_driver
    for (genvar owner = 0; owner < SOURCES; owner++) begin : g_owner
      if (driver != owner) begin : g_pair
        events_foreign_zero :
        assert property ((driven[driver] & OWNED[owner] & ~OWNED[driver]) == '0)
        else
          $error(
              "%s drives event fields %b owned by %s",
              NAMES[driver],
              driven[driver] & OWNED[owner] & ~OWNED[driver],
              NAMES[owner]
          );
      end
    end
  end

endmodule
