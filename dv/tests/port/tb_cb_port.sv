// Unit test of cb_port against an AXI4 burst model and a line-level responder.
module tb_cb_port;

  import cb_pkg::*;

`ifdef CB_REDUCED
  localparam cb_cfg_t Cfg = CbCfgReduced;
`else
  localparam cb_cfg_t Cfg = CbCfgFull;
`endif

  localparam int unsigned WatchdogCycles = 400000;
  localparam int unsigned ReadyDelay = 30;
  localparam int unsigned LineBytes = 64;
  localparam longint unsigned ErrorRegion = 64'h1_0000_0000;  // address bit 32
  localparam longint unsigned ReadBase = 64'h0000_0100_0000;
  localparam longint unsigned WriteBase = 64'h0000_0200_0000;
  localparam int unsigned ThroughputLines = 200;

  typedef longint unsigned addr_t64;

  typedef struct {
    bit          write;
    bit [7:0]    id;
    addr_t64     addr;
    int unsigned len;
    int unsigned size;
    bit [1:0]    burst;
    bit          lock;
    bit [4:0]    user;
  } txn_t;

  typedef struct {
    logic [511:0] data;
    logic [63:0]  strb;
    logic         last;
  } wbeat_t;

  typedef struct {
    bit [63:0]    lanes;
    addr_t64      line_base;
    logic [511:0] data;
    bit [1:0]     resp;
    bit           last;
    bit           check_data;
  } rbeat_t;

  typedef struct {
    int unsigned  due;
    bit           write;
    rob_tag_t     tag;
    bit [1:0]     resp;
    logic [511:0] data;
  } pending_t;

  // CLOCK AND RESET
  logic clk;
  logic rst_n;
  logic ready;

  initial clk = 1'b0;
  always #5 clk = !clk;

  // DUT
  cb_up_req_t                axi_req;
  cb_up_rsp_t                axi_rsp;
  logic                      lreq_valid;
  cb_lreq_t                  lreq;
  slice_id_t                 lreq_slice;
  logic       [NumParts-1:0] lreq_part;
  line_t                     lreq_data;
  logic                      lreq_ready;
  logic                      rdrsp_valid;
  cb_rdrsp_t                 rdrsp;
  logic                      wrack_valid;
  cb_wrack_t                 wrack;

  cb_port #(
      .Cfg   (Cfg),
      .PortId(0)
  ) u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .ready_i      (ready),
      .axi_req_i    (axi_req),
      .axi_rsp_o    (axi_rsp),
      .lreq_valid_o (lreq_valid),
      .lreq_o       (lreq),
      .lreq_slice_o (lreq_slice),
      .lreq_part_o  (lreq_part),
      .lreq_data_o  (lreq_data),
      .lreq_ready_i (lreq_ready),
      .rdrsp_valid_i(rdrsp_valid),
      .rdrsp_i      (rdrsp),
      .wrack_valid_i(wrack_valid),
      .wrack_i      (wrack)
  );

  // TEST STATE
  string              test_name;
  int unsigned        cycle;
  int unsigned        seed;

  // Knobs changed by the phases
  int unsigned        ar_gap_pct;
  int unsigned        aw_gap_pct;
  int unsigned        w_gap_pct;
  int unsigned        r_stall_pct;
  int unsigned        b_stall_pct;
  int unsigned        lreq_stall_pct;
  int unsigned        fast_delay_max;
  int unsigned        slow_delay_min;
  int unsigned        slow_delay_max;
  bit                 fixed_latency;

  // Stimulus queues
  txn_t               ar_queue       [       $];
  txn_t               aw_queue       [       $];
  wbeat_t             w_queue        [       $];

  // Expected responses per ID
  rbeat_t             exp_r          [     256] [$];
  bit           [1:0] exp_b          [     256] [$];
  int unsigned        exp_lines;
  int unsigned        seen_lines;
  int unsigned        open_reads;
  int unsigned        open_writes;
  int unsigned        r_checked;
  int unsigned        b_checked;

  // Memories: the reference model, and the one behind the responder
  byte unsigned       ref_mem        [addr_t64];
  byte unsigned       rsp_mem        [addr_t64];

  // Responder
  pending_t           pending        [       $];
  bit                 read_tag_busy  [      64];

  task automatic fail(input string reason);
    $display("FAIL %s: %s", test_name, reason);
    $fatal(1);
  endtask

  // MEMORY MODEL
  function automatic byte unsigned pattern(addr_t64 addr);
    return byte'((addr * 64'd2654435761) >> 13) ^ byte'(addr);
  endfunction

  function automatic byte unsigned ref_read(addr_t64 addr);
    return ref_mem.exists(addr) ? ref_mem[addr] : pattern(addr);
  endfunction

  function automatic byte unsigned rsp_read(addr_t64 addr);
    return rsp_mem.exists(addr) ? rsp_mem[addr] : pattern(addr);
  endfunction

  // Responses of the line responder, a property of the address only
  function automatic bit [1:0] responder_resp(addr_t64 line);
    if (((line << 6) & ErrorRegion) == 0) return RespOkay;
    if (line % 5 == 1) return RespSlvErr;
    if (line % 7 == 2) return RespDecErr;
    if (line % 11 == 3) return RespExOkay;
    return RespOkay;
  endfunction

  // The port never passes EXOKAY upstream
  function automatic bit [1:0] line_resp(addr_t64 line);
    return (responder_resp(line) == RespExOkay) ? RespOkay : responder_resp(line);
  endfunction

  function automatic bit [1:0] worse(bit [1:0] left, bit [1:0] right);
    return (left > right) ? left : right;
  endfunction

  // AXI4 BURST MODEL
  // Beat addresses and lanes follow the formulas of the AXI4 specification.
  function automatic addr_t64 beat_addr(txn_t t, int unsigned n);
    addr_t64 number_bytes;
    addr_t64 aligned;
    addr_t64 container;
    addr_t64 wrap_boundary;
    number_bytes = 64'd1 << t.size;
    aligned = (t.addr / number_bytes) * number_bytes;
    if (t.burst == BurstFixed || n == 0) return t.addr;
    if (t.burst == BurstIncr) return aligned + n * number_bytes;
    container = number_bytes * (t.len + 1);
    wrap_boundary = (t.addr / container) * container;
    return wrap_boundary + ((aligned - wrap_boundary + n * number_bytes) % container);
  endfunction

  function automatic bit [63:0] beat_lanes(txn_t t, int unsigned n);
    addr_t64            number_bytes;
    addr_t64            address;
    int unsigned        lower;
    int unsigned        upper;
    bit          [63:0] lanes;
    number_bytes = 64'd1 << t.size;
    address = beat_addr(t, n);
    lower = int'(address % LineBytes);
    if (t.burst == BurstFixed || n == 0) begin
      upper = int'(((address / number_bytes) * number_bytes) % LineBytes + number_bytes - 1);
    end else begin
      upper = lower + int'(number_bytes) - 1;
    end
    lanes = '0;
    for (int unsigned lane = lower; lane <= upper; lane++) lanes[lane] = 1'b1;
    return lanes;
  endfunction

  // Bursts the port answers with SLVERR without sending a line
  function automatic bit is_legal(txn_t t);
    if (t.burst == BurstReserved || t.size > 6) return 1'b0;
    if (t.burst == BurstWrap) begin
      if (!(t.len inside {1, 3, 7, 15})) return 1'b0;
      if (t.addr % (64'd1 << t.size) != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  // TRANSACTIONS
  // A read's beats and lines come from the model at the time it is queued,
  // so reads and writes in flight together must not share bytes.
  task automatic queue_read(txn_t t);
    addr_t64 prev_line;
    addr_t64 line;
    rbeat_t  beat;
    t.write = 1'b0;
    ar_queue.push_back(t);
    open_reads++;
    prev_line = '1;
    for (int unsigned n = 0; n <= t.len; n++) begin
      beat.last = (n == t.len);
      if (!is_legal(t)) begin
        beat.lanes      = '0;
        beat.line_base  = 0;
        beat.data       = '0;
        beat.resp       = RespSlvErr;
        beat.check_data = 1'b0;
      end else begin
        line = beat_addr(t, n) >> 6;
        if (n == 0 || line != prev_line) exp_lines++;
        prev_line       = line;
        beat.lanes      = beat_lanes(t, n);
        beat.line_base  = line << 6;
        beat.resp       = line_resp(line);
        beat.check_data = 1'b1;
        for (int unsigned lane = 0; lane < LineBytes; lane++) begin
          beat.data[lane*8+:8] = ref_read(beat.line_base + lane);
        end
      end
      exp_r[t.id].push_back(beat);
    end
  endtask

  task automatic queue_write(txn_t t, int unsigned strobe_mode);
    wbeat_t         beat;
    addr_t64        line;
    addr_t64        prev_line;
    bit      [63:0] lanes;
    bit      [63:0] run_mask;
    bit      [ 1:0] resp;
    t.write = 1'b1;
    aw_queue.push_back(t);
    open_writes++;
    resp      = is_legal(t) ? RespOkay : RespSlvErr;
    run_mask  = '0;
    prev_line = '1;
    for (int unsigned n = 0; n <= t.len; n++) begin
      lanes = is_legal(t) ? beat_lanes(t, n) : '0;
      line  = beat_addr(t, n) >> 6;
      for (int unsigned lane = 0; lane < LineBytes; lane++) beat.data[lane*8+:8] = 8'($urandom());
      case (strobe_mode)
        0: beat.strb = '1;  // lanes outside the beat are set too, and must be ignored
        1: beat.strb = {$urandom(), $urandom()};
        2: beat.strb = ($urandom_range(3) == 0) ? '0 : lanes;
        default: beat.strb = lanes;
      endcase
      beat.last = (n == t.len);
      w_queue.push_back(beat);
      if (!is_legal(t)) continue;

      // Runs of beats in one line make one line request
      if (n != 0 && line != prev_line) begin
        if (run_mask != 0) begin
          exp_lines++;
          resp = worse(resp, line_resp(prev_line));
        end
        run_mask = '0;
      end
      prev_line = line;
      run_mask |= beat.strb & lanes;
      for (int unsigned lane = 0; lane < LineBytes; lane++) begin
        if (beat.strb[lane] && lanes[lane]) ref_mem[(line<<6)+lane] = beat.data[lane*8+:8];
      end
    end
    if (is_legal(t) && run_mask != 0) begin
      exp_lines++;
      resp = worse(resp, line_resp(prev_line));
    end
    exp_b[t.id].push_back(resp);
  endtask

  function automatic txn_t make_txn(bit [7:0] id, addr_t64 addr, int unsigned len,
                                    int unsigned size, bit [1:0] burst);
    txn_t t;
    t.write = 1'b0;
    t.id    = id;
    t.addr  = addr;
    t.len   = len;
    t.size  = size;
    t.burst = burst;
    t.lock  = 1'b0;
    // partition from the page, stash from address bit 16
    t.user  = {1'(addr >> 16), 4'(addr >> 12)};
    return t;
  endfunction

  // Random legal burst inside one 4 KiB page at page_base
  function automatic txn_t random_txn(bit [7:0] id, addr_t64 page_base);
    txn_t        t;
    int unsigned size;
    int unsigned len;
    int unsigned kind;
    addr_t64     offset;
    addr_t64     span;
    size = $urandom_range(6);
    kind = $urandom_range(9);
    if (kind < 6) begin
      len  = ($urandom_range(3) == 0) ? $urandom_range(255) : $urandom_range(7);
      span = addr_t64'(len + 1) << size;
      while (span > 4096) begin
        len  = len / 2;
        span = addr_t64'(len + 1) << size;
      end
      offset = $urandom_range(4096 - int'(span));
      // unaligned starts for some INCR bursts
      if ($urandom_range(1) == 0) offset = (offset >> size) << size;
      t = make_txn(id, page_base + offset, len, size, BurstIncr);
    end else if (kind < 9) begin
      len    = (2 << $urandom_range(3)) - 1;
      offset = addr_t64'($urandom_range(4095)) & ~((addr_t64'(1) << size) - 1);
      t      = make_txn(id, page_base + offset, len, size, BurstWrap);
    end else begin
      len    = $urandom_range(15);
      offset = $urandom_range(4095 - (1 << size) + 1);
      t      = make_txn(id, page_base + offset, len, size, BurstFixed);
    end
    t.lock = ($urandom_range(7) == 0);
    return t;
  endfunction

  // AXI MASTER
  logic ar_valid;
  txn_t ar_txn;
  logic aw_valid;
  txn_t aw_txn;
  logic w_valid;
  wbeat_t w_beat;
  logic r_ready;
  logic b_ready;
  int unsigned ar_offered_early;

  function automatic cb_up_ax_t to_ax(txn_t t);
    cb_up_ax_t ax;
    ax       = '0;
    ax.id    = t.id;
    ax.addr  = AddrW'(t.addr);
    ax.len   = 8'(t.len);
    ax.size  = 3'(t.size);
    ax.burst = t.burst;
    ax.lock  = t.lock;
    ax.cache = 4'b0011;
    ax.user  = t.user;
    return ax;
  endfunction

  always_comb begin
    axi_req          = '0;
    axi_req.ar       = to_ax(ar_txn);
    axi_req.ar_valid = ar_valid;
    axi_req.aw       = to_ax(aw_txn);
    axi_req.aw_valid = aw_valid;
    axi_req.w.data   = w_beat.data;
    axi_req.w.strb   = w_beat.strb;
    axi_req.w.last   = w_beat.last;
    axi_req.w_valid  = w_valid;
    axi_req.r_ready  = r_ready;
    axi_req.b_ready  = b_ready;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid <= 1'b0;
      aw_valid <= 1'b0;
      w_valid  <= 1'b0;
      r_ready  <= 1'b0;
      b_ready  <= 1'b0;
    end else begin
      // AR
      if (ar_valid && axi_rsp.ar_ready) void'(ar_queue.pop_front());
      if (!ar_valid || axi_rsp.ar_ready) begin
        if (ar_queue.size() != 0 && $urandom_range(99) >= ar_gap_pct) begin
          ar_valid <= 1'b1;
          ar_txn   <= ar_queue[0];
        end else begin
          ar_valid <= 1'b0;
        end
      end

      // AW
      if (aw_valid && axi_rsp.aw_ready) void'(aw_queue.pop_front());
      if (!aw_valid || axi_rsp.aw_ready) begin
        if (aw_queue.size() != 0 && $urandom_range(99) >= aw_gap_pct) begin
          aw_valid <= 1'b1;
          aw_txn   <= aw_queue[0];
        end else begin
          aw_valid <= 1'b0;
        end
      end

      // W, which may run ahead of AW
      if (w_valid && axi_rsp.w_ready) void'(w_queue.pop_front());
      if (!w_valid || axi_rsp.w_ready) begin
        if (w_queue.size() != 0 && $urandom_range(99) >= w_gap_pct) begin
          w_valid <= 1'b1;
          w_beat  <= w_queue[0];
        end else begin
          w_valid <= 1'b0;
        end
      end

      r_ready <= ($urandom_range(99) >= r_stall_pct);
      b_ready <= ($urandom_range(99) >= b_stall_pct);
    end
  end

  // Nothing is accepted while the logic behind the port is not ready
  always @(posedge clk) begin
    if (rst_n && !ready) begin
      if (axi_rsp.ar_ready || axi_rsp.aw_ready || axi_rsp.w_ready) fail("ready while ready_i low");
      if (ar_valid) ar_offered_early++;
    end
  end

  // R AND B CHECKS
  always @(posedge clk) begin
    if (rst_n && axi_rsp.r_valid && r_ready) begin
      rbeat_t exp;
      bit [7:0] id;
      id = axi_rsp.r.id;
      if (exp_r[id].size() == 0) fail($sformatf("R beat for ID %0d with nothing expected", id));
      exp = exp_r[id].pop_front();
      if (axi_rsp.r.resp != exp.resp) begin
        fail($sformatf("ID %0d RRESP %0d, expected %0d", id, axi_rsp.r.resp, exp.resp));
      end
      if (axi_rsp.r.last != exp.last)
        fail($sformatf("ID %0d RLAST %0b, expected %0b", id, axi_rsp.r.last, exp.last));
      if (exp.check_data && exp.resp == RespOkay) begin
        for (int unsigned lane = 0; lane < LineBytes; lane++) begin
          if (exp.lanes[lane] && axi_rsp.r.data[lane*8+:8] !== exp.data[lane*8+:8]) begin
            fail($sformatf(
                 "ID %0d line %h lane %0d data %h, expected %h",
                 id,
                 exp.line_base,
                 lane,
                 axi_rsp.r.data[lane*8+:8],
                 exp.data[lane*8+:8]
                 ));
          end
        end
      end
      if (exp.last) open_reads--;
      r_checked++;
    end
    if (rst_n && axi_rsp.b_valid && b_ready) begin
      bit [1:0] exp;
      bit [7:0] id;
      id = axi_rsp.b.id;
      if (exp_b[id].size() == 0) fail($sformatf("B for ID %0d with nothing expected", id));
      exp = exp_b[id].pop_front();
      if (axi_rsp.b.resp != exp)
        fail($sformatf("ID %0d BRESP %0d, expected %0d", id, axi_rsp.b.resp, exp));
      open_writes--;
      b_checked++;
    end
  end

  // LINE RESPONDER
  // Odd lines answer slowly, so reads of one ID spread over fast and slow
  // lines come back out of order.
  function automatic int unsigned line_delay(addr_t64 line);
    if (fixed_latency) return fast_delay_max;
    if (line % 2 == 1) return $urandom_range(slow_delay_max, slow_delay_min);
    return $urandom_range(fast_delay_max);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lreq_ready  <= 1'b0;
      rdrsp_valid <= 1'b0;
      wrack_valid <= 1'b0;
    end else begin
      if (lreq_valid && lreq_ready) begin
        pending_t p;
        addr_t64  line;
        line = addr_t64'(lreq.line);
        seen_lines++;
        if (lreq.pid != 4'(line >> 6)) fail($sformatf("line %h partition %0d", line, lreq.pid));
        if (lreq.stash != (lreq.write && line[10]))
          fail($sformatf("line %h stash %0b", line, lreq.stash));
        p.write = lreq.write;
        p.tag   = lreq.tag;
        p.resp  = responder_resp(line);
        p.due   = cycle + line_delay(line);
        if (lreq.write) begin
          if (lreq.mask == '0) fail("write line request without bytes");
          for (int unsigned lane = 0; lane < LineBytes; lane++) begin
            if (lreq.mask[lane]) rsp_mem[(line<<6)+lane] = lreq_data[lane*8+:8];
          end
          p.data = '0;
        end else begin
          if (lreq.mask != '0) fail("read line request with a mask");
          if (read_tag_busy[lreq.tag]) fail($sformatf("read tag %0d reused while busy", lreq.tag));
          read_tag_busy[lreq.tag] = 1'b1;
          for (int unsigned lane = 0; lane < LineBytes; lane++)
          p.data[lane*8+:8] = rsp_read((line << 6) + lane);
        end
        pending.push_back(p);
      end
      lreq_ready  <= ($urandom_range(99) >= lreq_stall_pct);

      // one read response and one write acknowledgement per cycle, any due one
      rdrsp_valid <= 1'b0;
      wrack_valid <= 1'b0;
      begin
        int read_pick;
        int write_pick;
        int due_reads;
        int due_writes;
        read_pick  = -1;
        write_pick = -1;
        due_reads  = 0;
        due_writes = 0;
        foreach (pending[index]) begin
          if (pending[index].due <= cycle) begin
            if (!pending[index].write) begin
              due_reads++;
              if (read_pick < 0 || $urandom_range(due_reads - 1) == 0) read_pick = index;
            end else begin
              due_writes++;
              if (write_pick < 0 || $urandom_range(due_writes - 1) == 0) write_pick = index;
            end
          end
        end
        if (fixed_latency) begin
          // oldest first, to measure throughput
          read_pick  = -1;
          write_pick = -1;
          foreach (pending[index]) begin
            if (pending[index].due <= cycle && !pending[index].write && read_pick < 0)
              read_pick = index;
            if (pending[index].due <= cycle && pending[index].write && write_pick < 0)
              write_pick = index;
          end
        end
        if (read_pick >= 0) begin
          rdrsp_valid <= 1'b1;
          rdrsp.tag   <= pending[read_pick].tag;
          rdrsp.resp  <= pending[read_pick].resp;
          rdrsp.data  <= pending[read_pick].data;
          read_tag_busy[pending[read_pick].tag] = 1'b0;
        end
        if (write_pick >= 0) begin
          wrack_valid <= 1'b1;
          wrack.tag   <= pending[write_pick].tag;
          wrack.resp  <= pending[write_pick].resp;
        end
        if (read_pick > write_pick) begin
          pending.delete(read_pick);
          if (write_pick >= 0) pending.delete(write_pick);
        end else begin
          if (write_pick >= 0) pending.delete(write_pick);
          if (read_pick >= 0) pending.delete(read_pick);
        end
      end
    end
  end

  // THROUGHPUT PROBES
  int unsigned r_beats;
  int unsigned first_r_cycle;
  int unsigned last_r_cycle;
  int unsigned lreq_count;
  int unsigned first_lreq_cycle;
  int unsigned last_lreq_cycle;

  always @(posedge clk) begin
    if (rst_n && axi_rsp.r_valid && r_ready) begin
      if (r_beats == 0) first_r_cycle = cycle;
      last_r_cycle = cycle;
      r_beats++;
    end
    if (rst_n && lreq_valid && lreq_ready) begin
      // The slice and one-hot partition are written from the specification's
      // hash, not taken from the package.
      logic [1:0] hash;
      hash = '0;
      for (int bit_index = 0; bit_index < LineAddrW; bit_index += 2) begin
        hash = hash ^ lreq.line[bit_index+:2];
      end
      if (lreq_slice != slice_id_t'(hash) || lreq_part != (NumParts'(1) << lreq.pid)) begin
        fail("line request with wrong slice or partition");
      end
      if (lreq_count == 0) first_lreq_cycle = cycle;
      last_lreq_cycle = cycle;
      lreq_count++;
    end
  end

  // FULL CONDITIONS
  // The run must reach every full state at least once.
  int unsigned rob_full_cycles;
  int unsigned wtrack_full_cycles;
  int unsigned lreq_full_cycles;
  int unsigned skid_full_cycles;

  always @(posedge clk) begin
    if (rst_n) begin
      if (!u_dut.u_rob.alloc_ready_o) rob_full_cycles++;
      if (!u_dut.u_wtrack.alloc_ready_o) wtrack_full_cycles++;
      if (u_dut.lreq_full) lreq_full_cycles++;
      if (32'(u_dut.u_rob.out_count) == 2) skid_full_cycles++;
    end
  end

  // WATCHDOG
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) fail("watchdog");
  end

  // PHASES
  task automatic set_knobs(int unsigned gap, int unsigned stall, int unsigned fast,
                           int unsigned slow_min, int unsigned slow_max);
    ar_gap_pct     = gap;
    aw_gap_pct     = gap;
    w_gap_pct      = gap;
    r_stall_pct    = stall;
    b_stall_pct    = stall;
    lreq_stall_pct = stall;
    fast_delay_max = fast;
    slow_delay_min = slow_min;
    slow_delay_max = slow_max;
  endtask

  task automatic drain(input string phase);
    int unsigned start;
    start = cycle;
    while (open_reads != 0 || open_writes != 0 || ar_queue.size() != 0 || aw_queue.size() != 0 ||
           w_queue.size() != 0 || pending.size() != 0) begin
      @(posedge clk);
      if (cycle - start > 100000) begin
        fail($sformatf(
             "%s did not drain: %0d reads, %0d writes open", phase, open_reads, open_writes));
      end
    end
    repeat (4) @(posedge clk);
    foreach (exp_r[id])
      if (exp_r[id].size() != 0) fail($sformatf("%s: ID %0d R beats missing", phase, id));
    foreach (exp_b[id])
      if (exp_b[id].size() != 0) fail($sformatf("%s: ID %0d B missing", phase, id));
    if (seen_lines != exp_lines) begin
      fail($sformatf("%s: %0d line requests, expected %0d", phase, seen_lines, exp_lines));
    end
  endtask

  task automatic check_memory(input string phase);
    foreach (ref_mem[addr]) begin
      if (rsp_read(addr) != ref_mem[addr]) begin
        fail($sformatf("%s: byte %h is %h, expected %h", phase, addr, rsp_read(addr), ref_mem[addr]
             ));
      end
    end
    foreach (rsp_mem[addr]) begin
      if (rsp_mem[addr] != ref_read(addr))
        fail($sformatf("%s: stray write to byte %h", phase, addr));
    end
  endtask

  addr_t64     write_pages[$];
  int unsigned incr_lens  [7] = '{0, 1, 3, 7, 15, 63, 255};
  int unsigned wrap_lens  [4] = '{1, 3, 7, 15};

  initial begin
    txn_t t;
    if (!$value$plusargs("test=%s", test_name)) test_name = "tb_cb_port";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle              = 0;
    exp_lines          = 0;
    seen_lines         = 0;
    open_reads         = 0;
    open_writes        = 0;
    r_beats            = 0;
    rob_full_cycles    = 0;
    wtrack_full_cycles = 0;
    lreq_full_cycles   = 0;
    skid_full_cycles   = 0;
    r_checked          = 0;
    b_checked          = 0;
    lreq_count         = 0;
    ar_offered_early   = 0;
    fixed_latency      = 1'b0;
    rdrsp              = '0;
    wrack              = '0;
    ar_txn             = make_txn(0, ReadBase, 0, 6, BurstIncr);
    aw_txn             = make_txn(0, WriteBase, 0, 6, BurstIncr);
    w_beat             = '{data: '0, strb: '0, last: 1'b0};
    set_knobs(0, 0, 2, 20, 60);

    // Fall from high, so that the reset stages see an edge whatever the
    // random start value of rst_n
    rst_n = 1'b1;
    #0 rst_n = 1'b0;
    ready = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    // READY LOW AFTER RESET
    // A read is offered at once and must wait for ready_i.
    queue_read(make_txn(8'h11, ReadBase, 0, 6, BurstIncr));
    queue_write(make_txn(8'h11, WriteBase + 64'h90_0000, 1, 6, BurstIncr), 3);
    repeat (ReadyDelay) @(posedge clk);
    if (ar_offered_early == 0) fail("no request was offered before ready_i");
    ready <= 1'b1;
    drain("first access");
    check_memory("first access");

    // EVERY BURST SHAPE, ONE AT A TIME
    for (int unsigned size = 0; size <= 6; size++) begin
      // INCR, aligned and unaligned, short and long
      foreach (incr_lens[index]) begin
        int unsigned len;
        addr_t64     base;
        len = incr_lens[index];
        if ((addr_t64'(len + 1) << size) > 4096) continue;
        base = ReadBase + addr_t64'(size * 16 + index) * 4096;
        queue_read(make_txn(8'(size), base, len, size, BurstIncr));
        queue_read(make_txn(
                   8'(size), base + 4096 - ((addr_t64'(len + 1) << size)), len, size, BurstIncr));
        if ((addr_t64'(len + 1) << size) + 64 <= 4096) begin
          queue_read(make_txn(8'(size + 8), base + 37, len, size, BurstIncr));
        end
      end
      // WRAP of 2, 4, 8 and 16 beats, starting inside the container
      foreach (wrap_lens[index]) begin
        int unsigned len;
        addr_t64     base;
        len  = wrap_lens[index];
        base = ReadBase + 64'h10_0000 + addr_t64'(size * 8 + index) * 4096 + 1024;
        queue_read(make_txn(8'(size + 16), base + (addr_t64'(len) << size), len, size, BurstWrap));
        queue_read(make_txn(8'(size + 16), base + (addr_t64'(1) << size), len, size, BurstWrap));
        queue_read(make_txn(8'(size + 16), base, len, size, BurstWrap));
      end
      // FIXED
      queue_read(make_txn(
                 8'(size + 24), ReadBase + 64'h20_0000 + size * 4096 + 5, 15, size, BurstFixed));
      queue_read(make_txn(
                 8'(size + 24), ReadBase + 64'h20_0000 + size * 4096 + 64, 0, size, BurstFixed));
      drain($sformatf("read shapes size %0d", size));
    end

    // Reserved burst type and exclusive access
    queue_read(make_txn(8'h40, ReadBase, 7, 6, BurstReserved));
    t = make_txn(8'h40, ReadBase + 128, 3, 6, BurstIncr);
    t.lock = 1'b1;
    queue_read(t);
    queue_read(make_txn(8'h40, ReadBase + 4096, 255, 2, BurstReserved));
    queue_read(make_txn(8'h40, ReadBase + 8192 + 2, 3, 2, BurstWrap));
    queue_read(make_txn(8'h42, ReadBase + 8192, 4, 2, BurstWrap));
    queue_read(make_txn(8'h40, ReadBase + 8192, 1, 7, BurstIncr));
    queue_read(make_txn(8'h40, ReadBase + 8192 + 64, 0, 6, BurstIncr));
    drain("reserved and exclusive reads");

    // Write shapes, each into its own page
    for (int unsigned size = 0; size <= 6; size++) begin
      int unsigned page;
      page = 0;
      foreach (incr_lens[index]) begin
        int unsigned len;
        addr_t64     base;
        len = incr_lens[index];
        if ((addr_t64'(len + 1) << size) > 4096) continue;
        base = WriteBase + addr_t64'(size * 64 + page) * 4096;
        page += 3;
        queue_write(make_txn(8'(size), base, len, size, BurstIncr), index % 4);
        queue_write(
            make_txn(
            8'(size), base + 4096 + 4096 - ((addr_t64'(len + 1) << size)), len, size, BurstIncr),
            3);
        if ((addr_t64'(len + 1) << size) + 64 <= 4096) begin
          queue_write(make_txn(8'(size + 8), base + 2 * 4096 + 37, len, size, BurstIncr), 0);
        end
        write_pages.push_back(base);
      end
      foreach (wrap_lens[index]) begin
        int unsigned len;
        addr_t64     base;
        len  = wrap_lens[index];
        base = WriteBase + addr_t64'(size * 64 + 40 + index * 3) * 4096 + 1024;
        queue_write(make_txn(8'(size + 16), base + (addr_t64'(len) << size), len, size, BurstWrap),
                    1);
        queue_write(make_txn(
                    8'(size + 16), base + 4096 + (addr_t64'(1) << size), len, size, BurstWrap), 3);
        queue_write(make_txn(8'(size + 16), base + 2 * 4096, len, size, BurstWrap), 2);
      end
      queue_write(
          make_txn(
          8'(size + 24), WriteBase + addr_t64'(size * 64 + 60) * 4096 + 5, 15, size, BurstFixed),
          1);
      queue_write(
          make_txn(
          8'(size + 24), WriteBase + addr_t64'(size * 64 + 61) * 4096 + 64, 3, size, BurstFixed),
          3);
      drain($sformatf("write shapes size %0d", size));
      check_memory($sformatf("write shapes size %0d", size));
    end

    queue_write(make_txn(8'h41, WriteBase + 64'h80_0000, 3, 6, BurstReserved), 3);
    t = make_txn(8'h41, WriteBase + 64'h80_1000, 1, 6, BurstIncr);
    t.lock = 1'b1;
    queue_write(t, 3);
    queue_write(make_txn(8'h41, WriteBase + 64'h80_2000 + 4, 7, 3, BurstWrap), 3);
    queue_write(make_txn(8'h43, WriteBase + 64'h80_3000, 2, 3, BurstWrap), 3);
    queue_write(make_txn(8'h41, WriteBase + 64'h80_4000, 0, 7, BurstIncr), 1);
    queue_write(make_txn(8'h41, WriteBase + 64'h80_5000 + 3, 0, 2, BurstIncr), 3);
    drain("reserved and exclusive writes");
    check_memory("reserved and exclusive writes");

    // MIXED RESPONSES
    // Multi-line write bursts in the error region, so B carries the worst
    // response of its lines, and reads with errors on some lines.
    set_knobs(20, 20, 3, 20, 60);
    for (int unsigned n = 0; n < 60; n++) begin
      queue_write(
          make_txn(
          8'(n % 4), ErrorRegion + WriteBase + addr_t64'(n) * 4096, $urandom_range(15), 6, BurstIncr
          ), 3);
      queue_read(make_txn(
                 8'(n % 3),
                 ErrorRegion + ReadBase + addr_t64'(n) * 4096 + $urandom_range(
                     63
                 ),
                 $urandom_range(
                     31
                 ),
                 $urandom_range(
                     6
                 ),
                 BurstIncr
                 ));
    end
    drain("mixed responses");
    check_memory("mixed responses");

    // SAME ID OVER FAST AND SLOW LINES
    set_knobs(5, 30, 3, 40, 120);
    for (int unsigned n = 0; n < 300; n++) begin
      queue_read(make_txn(
                 8'($urandom_range(1)), ReadBase + 64'h40_0000 + addr_t64'(n) * 64, 0, 6, BurstIncr
                 ));
      if (n % 10 == 0) begin
        queue_read(make_txn(8'h7, ReadBase + 64'h50_0000 + addr_t64'(n) * 4096 + 64, 7, 6, BurstIncr
                   ));
      end
    end
    drain("same ID split");

    // Slow single-line writes fill the write tracker
    for (int unsigned n = 0; n < 150; n++) begin
      queue_write(make_txn(
                  8'($urandom_range(
                      3
                  )),
                  WriteBase + 64'hB0_0000 + addr_t64'(2 * n + 1) * 64,
                  0,
                  6,
                  BurstIncr
                  ), 1);
    end
    drain("write tracker full");
    check_memory("write tracker full");

    // RANDOM TRAFFIC WITH BACKPRESSURE
    // Reads and writes use separate pages while in flight together.
    for (int unsigned round = 0; round < 6; round++) begin
      set_knobs((round % 3) * 20, (round % 2) * 40 + 10, 4, 20, 80);
      for (int unsigned n = 0; n < 150; n++) begin
        addr_t64 page;
        page = ((round % 2) ? ErrorRegion : 0) + 64'h0300_0000 + addr_t64'(round * 256 + n) * 4096;
        if ($urandom_range(1) == 0) begin
          queue_read(random_txn(8'($urandom_range(5)), page));
        end else begin
          queue_write(random_txn(8'($urandom_range(5)), page), $urandom_range(3));
          write_pages.push_back(page);
        end
      end
      drain($sformatf("random round %0d", round));
      check_memory($sformatf("random round %0d", round));
    end

    // RESET UNDER TRAFFIC
    // Every transaction in flight is abandoned. The responder memory then
    // holds exactly the line writes that were made, so the model restarts
    // from it. A read is offered in the first cycle after reset.
    set_knobs(5, 20, 4, 20, 80);
    for (int unsigned n = 0; n < 120; n++) begin
      addr_t64 page;
      page = 64'h0500_0000 + addr_t64'(n) * 4096;
      if (n % 2 == 0) queue_read(random_txn(8'($urandom_range(3)), page));
      else queue_write(random_txn(8'($urandom_range(3)), page), $urandom_range(3));
    end
    repeat (400) @(posedge clk);
    if (open_reads == 0 && open_writes == 0) fail("reset test: traffic finished before the reset");
    rst_n <= 1'b0;
    ready <= 1'b0;
    @(posedge clk);
    ar_queue.delete();
    aw_queue.delete();
    w_queue.delete();
    pending.delete();
    foreach (exp_r[id]) exp_r[id].delete();
    foreach (exp_b[id]) exp_b[id].delete();
    foreach (read_tag_busy[tag]) read_tag_busy[tag] = 1'b0;
    ref_mem          = rsp_mem;
    exp_lines        = 0;
    seen_lines       = 0;
    open_reads       = 0;
    open_writes      = 0;
    ar_offered_early = 0;
    repeat (2) @(posedge clk);
    queue_read(make_txn(8'h22, ReadBase + 64'h70_0000, 3, 6, BurstIncr));
    queue_write(make_txn(8'h22, WriteBase + 64'h91_0000, 3, 6, BurstIncr), 1);
    rst_n <= 1'b1;
    repeat (ReadyDelay) @(posedge clk);
    if (ar_offered_early == 0) fail("no request was offered before ready_i after reset");
    ready <= 1'b1;
    drain("first access after reset");
    check_memory("first access after reset");
    for (int unsigned n = 0; n < 60; n++) begin
      addr_t64 page;
      page = 64'h0600_0000 + addr_t64'(n) * 4096;
      if (n % 2 == 0) queue_read(random_txn(8'($urandom_range(3)), page));
      else begin
        queue_write(random_txn(8'($urandom_range(3)), page), $urandom_range(3));
        write_pages.push_back(page);
      end
    end
    drain("traffic after reset");
    check_memory("traffic after reset");

    // READ BACK
    // Everything written is read back through the port.
    set_knobs(10, 10, 4, 10, 30);
    foreach (write_pages[index]) begin
      queue_read(make_txn(8'(index % 16), write_pages[index] & ~addr_t64'(4095), 63, 6, BurstIncr));
    end
    drain("read back");

    // THROUGHPUT
    // Single-line reads with a fixed responder latency and no backpressure
    // must give one R beat and one line request per cycle.
    set_knobs(0, 0, 6, 6, 6);
    fixed_latency = 1'b1;
    repeat (10) @(posedge clk);
    r_beats    = 0;
    lreq_count = 0;
    for (int unsigned n = 0; n < ThroughputLines; n++) begin
      queue_read(make_txn(8'(n % 4), ReadBase + 64'h60_0000 + addr_t64'(n) * 64, 0, 6, BurstIncr));
    end
    drain("throughput");
    if (r_beats != ThroughputLines) fail($sformatf("throughput: %0d R beats", r_beats));
    $display("throughput: %0d R beats in %0d cycles, %0d line requests in %0d cycles", r_beats,
             last_r_cycle - first_r_cycle + 1, lreq_count, last_lreq_cycle - first_lreq_cycle + 1);
    if (last_r_cycle - first_r_cycle + 1 > ThroughputLines + 2) fail("R below one beat per cycle");
    if (last_lreq_cycle - first_lreq_cycle + 1 > ThroughputLines + 2)
      fail("line requests below one per cycle");

    // Single-line writes, one W beat and one line request per cycle
    lreq_count = 0;
    for (int unsigned n = 0; n < ThroughputLines; n++) begin
      queue_write(make_txn(8'(n % 4), WriteBase + 64'hA0_0000 + addr_t64'(n) * 64, 0, 6, BurstIncr),
                  3);
    end
    drain("write throughput");
    check_memory("write throughput");
    $display("throughput: %0d write line requests in %0d cycles", lreq_count,
             last_lreq_cycle - first_lreq_cycle + 1);
    if (lreq_count != ThroughputLines)
      fail($sformatf("write throughput: %0d line requests", lreq_count));
    if (last_lreq_cycle - first_lreq_cycle + 1 > ThroughputLines + 2) begin
      fail("write line requests below one per cycle");
    end

    $display("checked %0d R beats, %0d B responses, %0d line requests, %0d bytes written",
             r_checked, b_checked, seen_lines, ref_mem.size());
    $display("full cycles: reorder buffer %0d, write tracker %0d, line requests %0d, R skid %0d",
             rob_full_cycles, wtrack_full_cycles, lreq_full_cycles, skid_full_cycles);
    if (rob_full_cycles == 0) fail("reorder buffer never full");
    if (wtrack_full_cycles == 0) fail("write tracker never full");
    if (lreq_full_cycles == 0) fail("line request queue never full");
    if (skid_full_cycles == 0) fail("R skid never full");
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
