interface tsh_peak_if;
  import tsh_pkg::*;

  logic req_valid;
  ctx_tag_t req_tag;
  logic [WINDOW_INDEX_BITS-1:0] req_window;
  logic rsp_valid;
  logic rsp_ready;
  logic rsp_zero_admit;
  peak_t [PEAKS_PER_WINDOW-1:0] rsp_peaks;

  modport table_side(
      input req_valid,
      input req_tag,
      input req_window,
      output rsp_valid,
      output rsp_ready,
      output rsp_zero_admit,
      output rsp_peaks
  );

  modport matcher(
      output req_valid,
      output req_tag,
      output req_window,
      input rsp_valid,
      input rsp_ready,
      input rsp_zero_admit,
      input rsp_peaks
  );
endinterface
