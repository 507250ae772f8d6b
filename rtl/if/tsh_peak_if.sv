interface tsh_peak_if;
  import tsh_pkg::*;

  logic req_valid;
  logic req_bank;
  logic [WINDOW_INDEX_BITS-1:0] req_window;
  logic rsp_valid;
  logic rsp_ready;
  peak_t [PEAKS_PER_WINDOW-1:0] rsp_peaks;

  modport table_side(
      input req_valid,
      input req_bank,
      input req_window,
      output rsp_valid,
      output rsp_ready,
      output rsp_peaks
  );

  modport matcher(
      output req_valid,
      output req_bank,
      output req_window,
      input rsp_valid,
      input rsp_ready,
      input rsp_peaks
  );
endinterface
