module tsh_tb_ddr (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              awvalid,
    output logic                              awready,
    input  logic [  tsh_pkg::AXI_ID_BITS-1:0] awid,
    input  logic [tsh_pkg::AXI_ADDR_BITS-1:0] awaddr,
    input  logic [ tsh_pkg::AXI_LEN_BITS-1:0] awlen,
    input  logic                              wvalid,
    output logic                              wready,
    input  logic [tsh_pkg::AXI_DATA_BITS-1:0] wdata,
    input  logic [tsh_pkg::AXI_STRB_BITS-1:0] wstrb,
    input  logic                              wlast,
    output logic                              bvalid,
    input  logic                              bready,
    output logic [  tsh_pkg::AXI_ID_BITS-1:0] bid,
    output logic [                       1:0] bresp,
    input  logic                              arvalid,
    output logic                              arready,
    input  logic [  tsh_pkg::AXI_ID_BITS-1:0] arid,
    input  logic [tsh_pkg::AXI_ADDR_BITS-1:0] araddr,
    input  logic [ tsh_pkg::AXI_LEN_BITS-1:0] arlen,
    output logic                              rvalid,
    input  logic                              rready,
    output logic [  tsh_pkg::AXI_ID_BITS-1:0] rid,
    output logic [tsh_pkg::AXI_DATA_BITS-1:0] rdata,
    output logic [                       1:0] rresp,
    output logic                              rlast
);
  import tsh_pkg::*;
  import tsh_tb_pkg::*;

  localparam int unsigned BEAT_SHIFT = $clog2(AXI_BEAT_BYTES);
  localparam int unsigned W_BUFFER_DEPTH = 64;

  typedef struct {
    logic [AXI_ID_BITS-1:0] id;
    longint addr;
    int len;
    int beat;
    longint ready_cycle;
  } read_t;

  typedef struct {
    longint addr;
    int len;
    int beat;
    logic [1:0] resp;
  } write_t;

  typedef struct {
    longint ready_cycle;
    logic [1:0] resp;
  } bresp_t;

  typedef struct {
    logic [AXI_DATA_BITS-1:0] data;
    logic [AXI_STRB_BITS-1:0] strb;
    logic last;
  } wbeat_t;

  // memory, one entry per 32-byte beat
  logic [AXI_DATA_BITS-1:0] mem[longint];
  logic [AXI_STRB_BITS-1:0] written[longint];

  // controls
  int read_latency = 128;
  int read_jitter = 0;
  bit reorder = 1'b1;
  bit interleave = 1'b1;
  int ar_ready_percent = 100;
  int aw_ready_percent = 100;
  int w_ready_percent = 100;
  int write_latency = 16;
  int write_jitter = 0;

  // AR and AW held low for a number of clocks from the start of one frame
  int address_stall_frame = -1;
  int address_stall_cycles = 0;
  int address_stall_left = 0;
  bit address_stall_done = 1'b0;

  // injected read errors
  longint error_lo[$];
  longint error_hi[$];
  logic [1:0] error_resp[$];

  // injected write errors
  longint write_error_lo[$];
  longint write_error_hi[$];
  logic [1:0] write_error_resp[$];
  int refused[longint];

  // last write of each beat, for the mismatch report
  longint written_cycle[longint];
  int written_frame[longint];
  int report_limit = 0;

  // traffic accounting per named region
  string region_name[$];
  longint region_lo[$];
  longint region_hi[$];
  longint region_read_bytes[$];
  longint region_write_bytes[$];

  // measurements
  longint reads_accepted = 0;
  longint reads_completed = 0;
  longint reads_cancelled = 0;
  longint read_beats = 0;
  longint error_beats = 0;
  longint unwritten_read_beats = 0;
  longint writes_accepted = 0;
  longint writes_completed = 0;
  longint responses_sent = 0;
  longint writes_cancelled = 0;
  longint write_beats = 0;
  longint refused_bursts = 0;
  longint error_responses = 0;
  longint first_error_response_cycle = -1;
  int reads_in_flight_max = 0;
  longint reads_in_flight_sum = 0;
  bit measuring = 1'b0;
  longint measured_cycles = 0;
  longint measured_in_flight_sum = 0;
  longint last_activity_cycle = 0;

  read_t reads[$];
  write_t writes[$];
  wbeat_t wbuffer[$];
  bresp_t bqueue[$];
  int current_read = -1;

  initial begin
    awready = 1'b0;
    wready  = 1'b0;
    arready = 1'b0;
    bvalid  = 1'b0;
    bid     = '0;
    bresp   = '0;
    rvalid  = 1'b0;
    rid     = '0;
    rdata   = '0;
    rresp   = '0;
    rlast   = 1'b0;
  end

  // a test that takes these calls this after setting its own values
  function automatic void take_plusargs();
    void'($value$plusargs("DDR_READ_LATENCY=%d", read_latency));
    void'($value$plusargs("DDR_READ_JITTER=%d", read_jitter));
    void'($value$plusargs("DDR_WRITE_LATENCY=%d", write_latency));
    void'($value$plusargs("DDR_WRITE_JITTER=%d", write_jitter));
    void'($value$plusargs("DDR_AR_READY=%d", ar_ready_percent));
    void'($value$plusargs("DDR_AW_READY=%d", aw_ready_percent));
    void'($value$plusargs("DDR_W_READY=%d", w_ready_percent));
    void'($value$plusargs("DDR_STALL_FRAME=%d", address_stall_frame));
    void'($value$plusargs("DDR_STALL_CYCLES=%d", address_stall_cycles));
  endfunction

  function automatic void add_read_error(input longint lo, input longint hi,
                                         input logic [1:0] resp);
    error_lo.push_back(lo);
    error_hi.push_back(hi);
    error_resp.push_back(resp);
    tsh_tb_top.u_sb.queue_read_error(lo, hi, int'(resp));
  endfunction

  function automatic void add_write_error(input longint lo, input longint hi,
                                          input logic [1:0] resp);
    write_error_lo.push_back(lo);
    write_error_hi.push_back(hi);
    write_error_resp.push_back(resp);
    tsh_tb_top.u_sb.queue_write_error(lo, hi, int'(resp));
  endfunction

  function automatic void add_region(input string name, input longint lo, input longint hi);
    region_name.push_back(name);
    region_lo.push_back(lo);
    region_hi.push_back(hi);
    region_read_bytes.push_back(0);
    region_write_bytes.push_back(0);
  endfunction

  function automatic longint region_bytes(input string name, input bit read);
    foreach (region_name[k])
    if (region_name[k] == name) return read ? region_read_bytes[k] : region_write_bytes[k];
    return -1;
  endfunction

  function automatic void count_region(input longint addr, input longint bytes, input bit read);
    foreach (region_name[k]) begin
      longint lo;
      longint hi;
      lo = (addr > region_lo[k]) ? addr : region_lo[k];
      hi = (addr + bytes < region_hi[k]) ? addr + bytes : region_hi[k];
      if (hi > lo) begin
        if (read) region_read_bytes[k] += hi - lo;
        else region_write_bytes[k] += hi - lo;
      end
    end
  endfunction

  // a beat's response comes from its own address, so one burst can mix OKAY and errored beats
  function automatic logic [1:0] read_resp(input longint addr, input int len);
    longint hi;
    hi = addr + longint'(len + 1) * AXI_BEAT_BYTES;
    foreach (error_lo[k]) if (addr < error_hi[k] && hi > error_lo[k]) return error_resp[k];
    return AXI_RESP_OKAY;
  endfunction

  // burst rules of the interface specification, so a longer or crossing burst is reported
  function automatic void check_read(input read_t entry);
    longint last_byte;
    last_byte = entry.addr + longint'(entry.len + 1) * AXI_BEAT_BYTES - 1;
    if (entry.len >= AXI_MAX_READ_BURST) begin
      $error("ddr: read at 0x%0h of %0d beats, the limit is %0d", entry.addr, entry.len + 1,
             AXI_MAX_READ_BURST);
    end
    if ((entry.addr >> 12) != (last_byte >> 12)) begin
      $error("ddr: read at 0x%0h of %0d beats crosses a 4 KiB boundary", entry.addr,
             entry.len + 1);
    end
    foreach (reads[k]) begin
      if (reads[k].id == entry.id) begin
        $error("ddr: read ID %0d reused while its read at 0x%0h is outstanding", entry.id,
               reads[k].addr);
      end
    end
  endfunction

  function automatic void check_write(input longint addr, input int len);
    if (len >= AXI_MAX_BURST) begin
      $error("ddr: write at 0x%0h of %0d beats, the limit is %0d", addr, len + 1, AXI_MAX_BURST);
    end
    if ((addr >> 12) != ((addr + longint'(len + 1) * AXI_BEAT_BYTES - 1) >> 12)) begin
      $error("ddr: write at 0x%0h of %0d beats crosses a 4 KiB boundary", addr, len + 1);
    end
  endfunction

  function automatic logic [1:0] write_resp(input longint addr, input int len);
    longint hi;
    hi = addr + longint'(len + 1) * AXI_BEAT_BYTES;
    foreach (write_error_lo[k]) begin
      if (addr < write_error_hi[k] && hi > write_error_lo[k]) return write_error_resp[k];
    end
    return AXI_RESP_OKAY;
  endfunction

  // most times any beat in [lo, hi) was refused
  function automatic int refused_max(input longint lo, input longint hi);
    int most = 0;
    foreach (refused[index]) begin
      if ((index << BEAT_SHIFT) >= lo && (index << BEAT_SHIFT) < hi && refused[index] > most)
        most = refused[index];
    end
    return most;
  endfunction

  // unwritten memory reads as a pattern of its address, so that a use of it shows
  function automatic logic [AXI_DATA_BITS-1:0] read_beat(input longint addr);
    longint index;
    logic [AXI_DATA_BITS-1:0] data;
    index = addr >>> BEAT_SHIFT;
    for (int word = 0; word < AXI_DATA_BITS / 32; word++) begin
      data[32*word+:32] = hash32(32'(index), 32'(index >>> 32), word);
    end
    if (!mem.exists(index)) begin
      unwritten_read_beats++;
      return data;
    end
    return mem[index];
  endfunction

  function automatic logic [7:0] byte_at(input longint addr);
    longint index;
    index = addr >>> BEAT_SHIFT;
    if (!mem.exists(index)) return 8'h00;
    return mem[index][8*(addr&(AXI_BEAT_BYTES-1))+:8];
  endfunction

  function automatic void write_beat(input longint addr, input logic [AXI_DATA_BITS-1:0] data,
                                     input logic [AXI_STRB_BITS-1:0] strb);
    longint index;
    logic [AXI_DATA_BITS-1:0] line;
    index = addr >>> BEAT_SHIFT;
    line  = mem.exists(index) ? mem[index] : '0;
    for (int k = 0; k < AXI_STRB_BITS; k++) if (strb[k]) line[8*k+:8] = data[8*k+:8];
    mem[index] = line;
    written[index] = (written.exists(index) ? written[index] : '0) | strb;
    written_cycle[index] = longint'(cycle);
    written_frame[index] = tsh_tb_top.u_sb.frames_in;
    count_region(addr, longint'($countones(strb)), 1'b0);
  endfunction

  // a refused beat stores nothing, and any earlier bytes it covers stop counting as written
  function automatic void refuse_beat(input longint addr, input logic [AXI_STRB_BITS-1:0] strb);
    longint index;
    index = addr >>> BEAT_SHIFT;
    if (strb == 0) return;
    refused[index] = (refused.exists(index) ? refused[index] : 0) + 1;
    if (written.exists(index)) written[index] &= ~strb;
  endfunction

  // the block forgets its writes at reset, so only later ones are checked
  function automatic void clear_written();
    written.delete();
  endfunction

  function automatic bit quiet();
    return reads.size() == 0 && writes.size() == 0 && wbuffer.size() == 0 &&
        bqueue.size() == 0 && !rvalid && !bvalid;
  endfunction

  function automatic int ready_reads(input longint now);
    int count = 0;
    foreach (reads[k]) if (reads[k].ready_cycle <= now) count++;
    return count;
  endfunction

  function automatic int pick_read(input longint now);
    int count;
    int choice;
    if (current_read >= 0 && !interleave) return current_read;
    count = ready_reads(now);
    if (count == 0) return -1;
    if (!reorder) return (reads[0].ready_cycle <= now) ? 0 : -1;
    choice = $urandom % count;
    foreach (reads[k]) begin
      if (reads[k].ready_cycle <= now) begin
        if (choice == 0) return k;
        choice--;
      end
    end
    return -1;
  endfunction

  function automatic string last_write(input longint index);
    if (!written_cycle.exists(index)) return "never written";
    return $sformatf("its beat last written in clock %0d with %0d frames in", written_cycle[index],
                     written_frame[index]);
  endfunction

  // one line per mismatching byte, up to +MEM_REPORT of them
  function automatic void report_byte(input longint addr, input string what, input longint index);
    if (report_limit <= 0) return;
    report_limit--;
    $display("ddr mismatch: byte 0x%0h %s, %s", addr, what, last_write(index));
  endfunction

  // compare with the model's image of the memory
  function automatic string check_image();
    logic [AXI_STRB_BITS-1:0] expected[longint];
    int count;
    int mismatches;
    string first;
    count = tsh_model_mem_count();
    if (!$value$plusargs("MEM_REPORT=%d", report_limit)) report_limit = 0;
    if (report_limit > 0) begin
      $display("ddr report: the model counts %0d scene cuts",
               tsh_model_reg_read(int'(REG_SCENE_CUTS)));
    end
    mismatches = 0;
    first = "";
    for (int k = 0; k < count; k++) begin
      longint addr;
      bit [AXI_DATA_BITS-1:0] data;
      int unsigned strb;
      longint index;
      tsh_model_mem_get(k, addr, data, strb);
      index = addr >>> BEAT_SHIFT;
      if ((addr & (AXI_BEAT_BYTES - 1)) != 0) return $sformatf("model beat %0d at 0x%0h", k, addr);
      expected[index] = (expected.exists(index) ? expected[index] : '0) | AXI_STRB_BITS'(strb);
      for (int b = 0; b < AXI_STRB_BITS; b++) begin
        if (!strb[b]) continue;
        if (!written.exists(index) || !written[index][b]) begin
          report_byte(addr + b, $sformatf("not written, model 0x%02h", data[8*b+:8]), index);
          if (mismatches++ == 0) first = $sformatf("byte 0x%0h never written", addr + b);
        end else if (mem[index][8*b+:8] != data[8*b+:8]) begin
          report_byte(addr + b, $sformatf(
                      "is 0x%02h, model 0x%02h", mem[index][8*b+:8], data[8*b+:8]), index);
          if (mismatches++ == 0) begin
            first = $sformatf("byte 0x%0h is 0x%02h, model 0x%02h", addr + b, mem[index][8*b+:8],
                              data[8*b+:8]);
          end
        end
      end
    end
    foreach (written[index]) begin
      logic [AXI_STRB_BITS-1:0] extra;
      extra = written[index] & ~(expected.exists(index) ? expected[index] : '0);
      if (extra != 0) begin
        report_byte(index << BEAT_SHIFT, $sformatf("beat written outside the model image (strobe %08h)", extra),
                    index);
        if (mismatches++ == 0) begin
          first = $sformatf(
              "bytes outside the model image written in beat 0x%0h (strobe %08h)",
              index << BEAT_SHIFT,
              extra
          );
        end
      end
    end
    if (mismatches == 0) return "";
    return $sformatf(
        "%0d memory mismatches over %0d model beats, first: %s", mismatches, count, first
    );
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      // The memory is reset with the block, so a transaction in flight is
      // cancelled and owes no response.
      reads_cancelled += reads.size();
      writes_cancelled += writes.size() + bqueue.size();
      reads.delete();
      writes.delete();
      wbuffer.delete();
      bqueue.delete();
      current_read = -1;
      clear_written();
      awready <= 1'b0;
      wready  <= 1'b0;
      arready <= 1'b0;
      bvalid  <= 1'b0;
      rvalid  <= 1'b0;
      rlast   <= 1'b0;
    end else begin
      // address and data acceptance
      if (awvalid && awready) begin
        check_write(longint'(awaddr), int'(awlen));
        writes.push_back('{addr: longint'(awaddr), len: int'(awlen), beat: 0,
                         resp: write_resp(longint'(awaddr), int'(awlen))});
        writes_accepted++;
        last_activity_cycle = longint'(cycle);
      end
      if (wvalid && wready) begin
        wbuffer.push_back('{data: wdata, strb: wstrb, last: wlast});
        last_activity_cycle = longint'(cycle);
      end
      if (arvalid && arready) begin
        read_t entry;
        entry.id = arid;
        entry.addr = longint'(araddr);
        entry.len = int'(arlen);
        entry.beat = 0;
        entry.ready_cycle = longint'(cycle) + read_latency + urandom_between(0, read_jitter);
        check_read(entry);
        reads.push_back(entry);
        reads_accepted++;
        count_region(longint'(araddr), longint'(arlen + 1) * AXI_BEAT_BYTES, 1'b1);
        if (reads.size() > reads_in_flight_max) reads_in_flight_max = reads.size();
        last_activity_cycle = longint'(cycle);
      end
      reads_in_flight_sum += reads.size();
      if (measuring) begin
        measured_cycles++;
        measured_in_flight_sum += reads.size();
      end

      // responses taken
      if (rvalid && rready) begin
        read_beats++;
        if (rresp != AXI_RESP_OKAY) error_beats++;
        reads[current_read].beat++;
        if (rlast) begin
          reads.delete(current_read);
          reads_completed++;
          current_read = -1;
        end else if (interleave) begin
          current_read = -1;
        end
        last_activity_cycle = longint'(cycle);
      end
      if (bvalid && bready) begin
        void'(bqueue.pop_front());
        responses_sent++;
        if (bresp != AXI_RESP_OKAY) begin
          error_responses++;
          if (first_error_response_cycle < 0) first_error_response_cycle = longint'(cycle);
        end
      end

      // write data into memory in address order
      while (writes.size() > 0 && wbuffer.size() > 0) begin
        wbeat_t beat;
        beat = wbuffer.pop_front();
        if (writes[0].resp == AXI_RESP_OKAY) begin
          write_beat(writes[0].addr + longint'(writes[0].beat) * AXI_BEAT_BYTES, beat.data,
                     beat.strb);
        end else begin
          refuse_beat(writes[0].addr + longint'(writes[0].beat) * AXI_BEAT_BYTES, beat.strb);
        end
        write_beats++;
        if (beat.last != (writes[0].beat == writes[0].len)) begin
          $error("ddr: wlast %0d on beat %0d of a %0d-beat burst at 0x%0h", beat.last,
                 writes[0].beat, writes[0].len + 1, writes[0].addr);
        end
        writes[0].beat++;
        if (writes[0].beat > writes[0].len) begin
          write_t done;
          done = writes.pop_front();
          bqueue.push_back('{ready_cycle: longint'(cycle) + write_latency +
                           urandom_between(0, write_jitter), resp: done.resp});
          if (done.resp != AXI_RESP_OKAY) refused_bursts++;
          writes_completed++;
        end
      end

      // next read beat
      if (!(rvalid && !rready)) begin
        int pick;
        pick = pick_read(longint'(cycle) + 1);
        if (pick >= 0) begin
          current_read = pick;
          rvalid <= 1'b1;
          rid    <= reads[pick].id;
          rdata  <= read_beat(reads[pick].addr + longint'(reads[pick].beat) * AXI_BEAT_BYTES);
          rresp  <= read_resp(reads[pick].addr + longint'(reads[pick].beat) * AXI_BEAT_BYTES, 0);
          rlast  <= reads[pick].beat == reads[pick].len;
        end else begin
          rvalid <= 1'b0;
          rlast  <= 1'b0;
        end
      end

      // next write response
      if (!(bvalid && !bready)) begin
        if (bqueue.size() > 0 && bqueue[0].ready_cycle <= longint'(cycle) + 1) begin
          bvalid <= 1'b1;
          bid    <= '0;
          bresp  <= bqueue[0].resp;
        end else begin
          bvalid <= 1'b0;
        end
      end

      // the start of frame k is the k + 1st start of frame the scoreboard has taken
      if (address_stall_frame >= 0 && !address_stall_done &&
          tsh_tb_top.u_sb.frames_in > address_stall_frame) begin
        address_stall_left = address_stall_cycles;
        address_stall_done = 1'b1;
      end

      // the draws come first, so a stall leaves the random sequence unchanged
      awready <= ($urandom % 100) < aw_ready_percent && address_stall_left == 0;
      wready  <= wbuffer.size() < W_BUFFER_DEPTH && ($urandom % 100) < w_ready_percent;
      arready <= ($urandom % 100) < ar_ready_percent && address_stall_left == 0;
      if (address_stall_left > 0) address_stall_left--;
    end
  end

endmodule
