`timescale 1ns / 1ps

module tb_axi_mem #(
    parameter ID_W = 6,
    parameter NUM_IDS = 64,
    parameter MAX_RD = 48
) (
    input wire clk,
    input wire rst,
    input wire [3:0] slice_id,
    input wire [ID_W-1:0] awid,
    input wire [47:0] awaddr,
    input wire [7:0] awlen,
    input wire [2:0] awsize,
    input wire [1:0] awburst,
    input wire awvalid,
    output logic awready,
    input wire [255:0] wdata,
    input wire [31:0] wstrb,
    input wire wlast,
    input wire wvalid,
    output logic wready,
    output logic [ID_W-1:0] bid,
    output logic [1:0] bresp,
    output logic bvalid,
    input wire bready,
    input wire [ID_W-1:0] arid,
    input wire [47:0] araddr,
    input wire [7:0] arlen,
    input wire [2:0] arsize,
    input wire [1:0] arburst,
    input wire arvalid,
    output logic arready,
    output logic [ID_W-1:0] rid,
    output logic [255:0] rdata,
    output logic [1:0] rresp,
    output logic rlast,
    output logic rvalid,
    input wire rready
);
  import "DPI-C" function void ref_mem_initial(input longint line, output bit [511:0] data);
  import "DPI-C" function int ref_error(input longint line);
  import "DPI-C" function void ref_mark_lost(input longint line);
  import "DPI-C" function int ref_check_memory(input longint line, input bit [511:0] data);
  import "DPI-C" function int ref_line_count();
  import "DPI-C" function longint ref_line_at(input int index);

  typedef struct {
    int id;
    longint line;
    longint ready_cycle;
    int beat;
    int error_beats;  // bit per beat that returns the error
    int error_resp;
    int mixed;  // beat 1 returns the other error code
  } read_t;

  typedef struct {
    int id;
    longint line;
  } write_t;

  typedef struct {
    int id;
    longint due;
    int resp;
    longint line;
  } bresp_t;

  // KNOBS
  int read_latency;  // cycles from AR handshake to the first beat
  int random_latency;  // draw each latency from read_latency_min to read_latency_max
  int read_latency_min;
  int read_latency_max;
  int ready_rate;  // per mille of cycles each ready is high
  int ready_wait_max;  // a valid waits at most this long for its ready
  int r_gap_rate;  // per mille of cycles R stays idle although data is due
  int b_delay_min;
  int b_delay_max;
  int interleave;  // R beats of different IDs interleave
  int exokay_rate;  // per mille of successes answered EXOKAY
  int error_beats_force;  // 1 to 3 fixes which beats of a failing read fail, 0 draws them
  int mixed_error_rate;  // per mille of failing reads whose beat 1 has the other error code
  int hold_reads;  // new reads wait until r_script names them
  longint r_script[$];  // R beats ahead of every other read, one entry a beat: a line, or -1 for an idle cycle
  int resp_script[longint][$];  // responses of the next reads of a line (0 OKAY, 2 SLVERR, 3 DECERR), over its error flags

  // STATE
  bit [511:0] mem[longint];
  read_t reads[$];
  write_t aw_queue[$];
  bit [255:0] w_data_queue[$];
  bit [31:0] w_strb_queue[$];
  bresp_t b_queue[$];
  int write_open[longint];  // AW issued, B not yet taken
  int read_open[longint];  // AR issued, last R not yet taken
  bit id_busy[NUM_IDS];
  int reads_outstanding;
  int r_current;  // index in reads of the beat on R, or -1
  int b_current;
  longint cycle;
  int ar_wait;
  int aw_wait;
  int w_wait;
  int errors;

  // counters
  longint r_beats;
  longint ar_count;
  longint aw_count;
  longint write_errors;
  longint read_errors;
  int max_reads_seen;

  // previous cycle, for the stability checks
  logic prev_arvalid, prev_arready, prev_awvalid, prev_awready, prev_wvalid, prev_wready;
  logic [ID_W+47:0] prev_ar, prev_aw;
  logic [288:0] prev_w;

  function automatic void defaults();
    read_latency = 40;
    random_latency = 0;
    read_latency_min = 1;
    read_latency_max = 80;
    ready_rate = 800;
    ready_wait_max = 8;
    r_gap_rate = 0;
    b_delay_min = 1;
    b_delay_max = 10;
    interleave = 1;
    exokay_rate = 50;
    error_beats_force = 0;
    mixed_error_rate = 0;
    hold_reads = 0;
  endfunction

  function automatic void complain(string text);
    errors++;
    $display("ERROR cycle %0d memory: %s", cycle, text);
  endfunction

  function automatic bit [511:0] read_line(longint line);
    bit [511:0] v;
    if (mem.exists(line)) return mem[line];
    ref_mem_initial(line, v);
    return v;
  endfunction

  function automatic void check_address(string channel, logic [47:0] addr, logic [7:0] len, logic [2:0] size,
                                        logic [1:0] burst);
    if (len != 8'd1 || size != 3'd5 || burst != 2'b01)
      complain($sformatf("%s len %0d size %0d burst %0d, expected 1, 5, INCR", channel, len, size, burst));
    if (addr[5:0] != 6'd0) complain($sformatf("%s address %h is not line aligned", channel, addr));
    if (addr[9:6] != slice_id) complain($sformatf("%s address %h is not in slice %0d", channel, addr, slice_id));
  endfunction

  // bytes under a low strobe carry zero
  function automatic void check_unused_bytes(int beat, logic [255:0] data, logic [31:0] strobes);
    int count;
    int first;
    count = 0;
    first = -1;
    for (int b = 0; b < 32; b++)
      if (!strobes[b] && data[8*b+:8] != 8'd0) begin
        count++;
        if (first < 0) first = b;
      end
    if (count > 0)
      complain($sformatf("W beat %0d: %0d bytes with a low strobe are not zero, byte %0d is %h (WSTRB %h)", beat,
                         count, first, data[8*first+:8], strobes));
  endfunction

  function automatic int next_ready(int wait_cycles);
    if (wait_cycles >= ready_wait_max) return 1;
    return $urandom_range(999, 0) < ready_rate;
  endfunction

  function automatic int pick_read();
    int candidates[$];
    if (r_script.size() > 0) begin
      foreach (reads[i]) if (reads[i].line == r_script[0]) return i;
      return -1;
    end
    foreach (reads[i]) begin
      if (reads[i].ready_cycle > cycle) continue;
      if (!interleave && reads[i].beat == 1) return i;
      candidates.push_back(i);
      if (!interleave) break;
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size() - 1, 0)];
  endfunction

  function automatic void perform_write();
    write_t w;
    bit [511:0] line_value;
    bit [63:0] strobes;
    bit [511:0] wide;
    bresp_t b;
    int flags;
    w = aw_queue.pop_front();
    wide = {w_data_queue[1], w_data_queue[0]};
    strobes = {w_strb_queue[1], w_strb_queue[0]};
    void'(w_data_queue.pop_front());
    void'(w_data_queue.pop_front());
    void'(w_strb_queue.pop_front());
    void'(w_strb_queue.pop_front());
    flags = ref_error(w.line);
    b.id = w.id;
    b.line = w.line;
    b.due = cycle + $urandom_range(b_delay_max, b_delay_min);
    if (flags & 12) begin
      b.resp = (flags & 4) ? 2 : 3;
      write_errors++;
      ref_mark_lost(w.line);
    end else begin
      b.resp = $urandom_range(999, 0) < exokay_rate ? 1 : 0;
      line_value = read_line(w.line);
      for (int i = 0; i < 64; i++)
        if (strobes[i]) line_value[8*i+:8] = wide[8*i+:8];
      mem[w.line] = line_value;
    end
    b_queue.push_back(b);
  endfunction

  function automatic void reset_state();
    reads.delete();
    aw_queue.delete();
    w_data_queue.delete();
    w_strb_queue.delete();
    b_queue.delete();
    r_script.delete();
    resp_script.delete();
    write_open.delete();
    read_open.delete();
    for (int i = 0; i < NUM_IDS; i++) id_busy[i] = 0;
    reads_outstanding = 0;
    r_current = -1;
    b_current = -1;
    ar_wait = 0;
    aw_wait = 0;
    w_wait = 0;
    arready <= 1'b0;
    awready <= 1'b0;
    wready <= 1'b0;
    rvalid <= 1'b0;
    bvalid <= 1'b0;
    rlast <= 1'b0;
    rid <= '0;
    bid <= '0;
    rresp <= 2'b00;
    bresp <= 2'b00;
    rdata <= '0;
  endfunction

  // memory against the model, at the end of a test
  function automatic int check_memory();
    int bad;
    longint line;
    bad = 0;
    foreach (mem[l]) bad += ref_check_memory(l, mem[l]);
    for (int i = 0; i < ref_line_count(); i++) begin
      line = ref_line_at(i);
      if (!mem.exists(line)) bad += ref_check_memory(line, read_line(line));
    end
    return bad;
  endfunction

  function automatic int idle();
    return reads.size() == 0 && aw_queue.size() == 0 && w_data_queue.size() == 0 && b_queue.size() == 0;
  endfunction

  initial begin
    defaults();
    errors = 0;
    cycle = 0;
    r_beats = 0;
    reset_state();
  end

  always @(posedge clk) begin
    read_t rd;
    write_t wr;
    longint line;
    int index;
    cycle = cycle + 1;
    if (rst) begin
      reset_state();
      prev_arvalid = 1'b0;
      prev_awvalid = 1'b0;
      prev_wvalid = 1'b0;
    end else begin
      // handshake stability
      if (prev_arvalid && !prev_arready && (!arvalid || prev_ar != {arid, araddr}))
        complain("ARVALID dropped or AR payload changed before ARREADY");
      if (prev_awvalid && !prev_awready && (!awvalid || prev_aw != {awid, awaddr}))
        complain("AWVALID dropped or AW payload changed before AWREADY");
      if (prev_wvalid && !prev_wready && (!wvalid || prev_w != {wlast, wstrb, wdata}))
        complain("WVALID dropped or W payload changed before WREADY");
      if ($isunknown({arvalid, awvalid, wvalid, rready, bready})) complain("valid or ready is unknown");

      // AR
      if (arvalid && arready) begin
        check_address("AR", araddr, arlen, arsize, arburst);
        line = longint'(araddr[47:6]);
        if (id_busy[arid]) complain($sformatf("ARID %0d reused while a transaction with it is open", arid));
        if (write_open.exists(line)) complain($sformatf("AR for line %h while its write waits for B", line));
        reads_outstanding++;
        if (reads_outstanding > MAX_RD)
          complain($sformatf("%0d reads outstanding, at most %0d allowed", reads_outstanding, MAX_RD));
        if (reads_outstanding > max_reads_seen) max_reads_seen = reads_outstanding;
        id_busy[arid] = 1;
        read_open[line] = read_open.exists(line) ? read_open[line] + 1 : 1;
        rd.id = int'(arid);
        rd.line = line;
        rd.ready_cycle = cycle + (random_latency ? $urandom_range(read_latency_max, read_latency_min) : read_latency);
        if (hold_reads) rd.ready_cycle = 64'h7fff_ffff_ffff_ffff;
        rd.beat = 0;
        rd.error_beats = 0;
        rd.error_resp = 0;
        rd.mixed = 0;
        if (resp_script.exists(line) && resp_script[line].size() > 0) rd.error_resp = resp_script[line].pop_front();
        else if (ref_error(line) & 3) rd.error_resp = (ref_error(line) & 1) ? 2 : 3;
        if (rd.error_resp >= 2) begin
          rd.error_beats = error_beats_force > 0 ? error_beats_force : $urandom_range(3, 1);
          if ($urandom_range(999, 0) < mixed_error_rate) begin
            rd.error_beats = 3;
            rd.mixed = 1;
          end
        end
        reads.push_back(rd);
        ar_count++;
      end

      // AW
      if (awvalid && awready) begin
        check_address("AW", awaddr, awlen, awsize, awburst);
        line = longint'(awaddr[47:6]);
        if (id_busy[awid]) complain($sformatf("AWID %0d reused while a transaction with it is open", awid));
        if (write_open.exists(line)) complain($sformatf("AW for line %h while another write waits for B", line));
        if (read_open.exists(line)) complain($sformatf("AW for line %h while a read waits for its last beat", line));
        id_busy[awid] = 1;
        write_open[line] = 1;
        wr.id = int'(awid);
        wr.line = line;
        aw_queue.push_back(wr);
        aw_count++;
      end

      // W
      if (wvalid && wready) begin
        if (wlast != (w_data_queue.size() % 2 == 1))
          complain($sformatf("WLAST %0d on beat %0d of a burst", wlast, w_data_queue.size() % 2));
        check_unused_bytes(w_data_queue.size() % 2, wdata, wstrb);
        w_data_queue.push_back(wdata);
        w_strb_queue.push_back(wstrb);
      end
      while (aw_queue.size() > 0 && w_data_queue.size() >= 2) perform_write();

      // R
      if (rvalid && rready) begin
        r_beats++;
        rd = reads[r_current];
        rd.beat++;
        if (rd.beat == 2) begin
          reads.delete(r_current);
          reads_outstanding--;
          id_busy[rd.id] = 0;
          read_open[rd.line] = read_open[rd.line] - 1;
          if (read_open[rd.line] == 0) read_open.delete(rd.line);
        end else reads[r_current] = rd;
        r_current = -1;
      end
      if (r_current < 0 && !(r_gap_rate > 0 && $urandom_range(999, 0) < r_gap_rate)) begin
        r_current = pick_read();
        // a scripted beat waits for its read, an idle entry passes at once
        if (r_script.size() > 0 && (r_current >= 0 || r_script[0] < 0)) void'(r_script.pop_front());
        if (r_current >= 0) begin
          rd = reads[r_current];
          rid <= rd.id[ID_W-1:0];
          rdata <= read_line(rd.line) >> (256 * rd.beat);
          rresp <= ((rd.error_beats >> rd.beat) & 1) ? rd.error_resp[1:0] ^ {1'b0, rd.mixed[0] & rd.beat[0]} :
              ($urandom_range(999, 0) < exokay_rate ? 2'b01 : 2'b00);
          if ((rd.error_beats >> rd.beat) & 1) read_errors++;
          rlast <= rd.beat == 1;
        end
      end
      rvalid <= r_current >= 0;

      // B
      if (bvalid && bready) begin
        id_busy[b_queue[b_current].id] = 0;
        write_open.delete(b_queue[b_current].line);
        b_queue.delete(b_current);
        b_current = -1;
      end
      if (b_current < 0) begin
        foreach (b_queue[i])
          if (b_current < 0 && b_queue[i].due <= cycle) b_current = i;
        if (b_current >= 0) begin
          bid <= b_queue[b_current].id[ID_W-1:0];
          bresp <= b_queue[b_current].resp[1:0];
        end
      end
      bvalid <= b_current >= 0;

      // ready signals
      ar_wait = arvalid && !arready ? ar_wait + 1 : 0;
      aw_wait = awvalid && !awready ? aw_wait + 1 : 0;
      w_wait = wvalid && !wready ? w_wait + 1 : 0;
      arready <= next_ready(ar_wait);
      awready <= next_ready(aw_wait);
      wready <= next_ready(w_wait);

      prev_arvalid = arvalid;
      prev_arready = arready;
      prev_awvalid = awvalid;
      prev_awready = awready;
      prev_wvalid = wvalid;
      prev_wready = wready;
      prev_ar = {arid, araddr};
      prev_aw = {awid, awaddr};
      prev_w = {wlast, wstrb, wdata};
    end
  end

endmodule
