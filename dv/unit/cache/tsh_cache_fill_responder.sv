module tsh_cache_fill_responder
  import tsh_pkg::*;
  import tsh_cache_tb_pkg::*;
#(
    parameter int unsigned MAX_OUTSTANDING_READS = 24
) (
    input logic clk,
    input logic rst_n,
    tsh_axi_rd_if.arbiter fill
);

  localparam int READ_LIMIT = MAX_OUTSTANDING_READS - NONPIXEL_READ_IDS;

  typedef struct {
    longint addr;
    int len;
    int beat;
    rd_tag_t tag;
    longint ready_cycle;
    bit released;
  } burst_t;

  // memory content and error ranges
  frame_t frames[$];
  error_range_t errors[$];

  // controls
  int limit = READ_LIMIT;
  int ar_ready_percent = 100;
  int latency_min = 1;
  int latency_max = 300;
  int beat_percent = 100;
  bit interleave = 1'b1;
  bit hold = 1'b0;

  // measurements
  longint cycle = 0;
  longint accepted = 0;
  longint beats = 0;
  longint error_beats = 0;
  longint unknown_beats = 0;
  int in_flight_max = 0;

  burst_t reads[$];
  int current = -1;

  function automatic int outstanding();
    return reads.size();
  endfunction

  function automatic logic [1:0] beat_resp(input longint addr);
    foreach (errors[k]) if (addr >= errors[k].lo && addr < errors[k].hi) return errors[k].resp;
    return AXI_RESP_OKAY;
  endfunction

  function automatic logic [AXI_DATA_BITS-1:0] beat_data(input longint addr);
    int group;
    int tx;
    int ty;
    int beat;
    foreach (frames[k]) begin
      if (decode_address(frames[k], addr, group, tx, ty, beat)) begin
        return slot_beat(frames[k], group, tx, ty, beat);
      end
    end
    unknown_beats++;
    return {8{mix(unsigned'(addr[31:0]))}};
  endfunction

  // let every held read go
  function automatic void release_all();
    foreach (reads[k]) begin
      reads[k].released = 1'b1;
      if (reads[k].ready_cycle < cycle) reads[k].ready_cycle = cycle;
    end
  endfunction

  function automatic bit eligible(input int index);
    if (reads[index].ready_cycle > cycle) return 1'b0;
    return !hold || reads[index].released;
  endfunction

  // A released read keeps the R channel until its last beat, so that a test can place the
  // last beat exactly. Other reads interleave at random.
  function automatic int pick_read();
    int count;
    int choice;
    if (current >= 0 && eligible(current) && (reads[current].released || !interleave)) begin
      return current;
    end
    foreach (reads[k]) if (reads[k].released && eligible(k)) return k;
    count = 0;
    foreach (reads[k]) if (eligible(k)) count++;
    if (count == 0) return -1;
    choice = random_range(0, count - 1);
    foreach (reads[k]) begin
      if (eligible(k)) begin
        if (choice == 0) return k;
        choice--;
      end
    end
    return -1;
  endfunction

  initial begin
    fill.ar_ready = 1'b0;
    fill.r_valid = 1'b0;
    fill.r_data = '0;
    fill.r_resp = '0;
    fill.r_last = 1'b0;
    fill.r_tag = '0;
  end

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      reads.delete();
      current = -1;
      fill.ar_ready <= 1'b0;
      fill.r_valid  <= 1'b0;
      fill.r_last   <= 1'b0;
    end else begin
      int pick;

      // requests
      if (fill.ar_valid && fill.ar_ready) begin
        burst_t entry;
        entry.addr = longint'(fill.ar_addr);
        entry.len = int'(fill.ar_len);
        entry.beat = 0;
        entry.tag = fill.ar_tag;
        entry.ready_cycle = cycle + longint'(random_range(latency_min, latency_max)) - 1;
        entry.released = 1'b0;
        reads.push_back(entry);
        accepted++;
        if (reads.size() > in_flight_max) in_flight_max = reads.size();
      end

      // next beat
      pick = -1;
      if (random_percent(beat_percent)) pick = pick_read();
      if (pick >= 0) begin
        longint addr;
        logic [1:0] resp;
        addr = reads[pick].addr + longint'(reads[pick].beat) * AXI_BEAT_BYTES;
        resp = beat_resp(addr);
        fill.r_valid <= 1'b1;
        fill.r_tag   <= reads[pick].tag;
        fill.r_resp  <= resp;
        fill.r_data  <= (resp == AXI_RESP_OKAY) ? beat_data(addr) : {8{random_word()}};
        fill.r_last  <= reads[pick].beat == reads[pick].len;
        beats++;
        if (resp != AXI_RESP_OKAY) error_beats++;
        if (reads[pick].beat == reads[pick].len) begin
          reads.delete(pick);
          current = -1;
        end else begin
          reads[pick].beat++;
          current = pick;
        end
      end else begin
        fill.r_valid <= 1'b0;
        fill.r_last  <= 1'b0;
      end

      // the arbiter's limit on pixel-class reads
      fill.ar_ready <= reads.size() < limit && random_percent(ar_ready_percent);
    end
  end

endmodule
