// Upstream AXI4 port that splits bursts into line requests.
module cb_port #(
    parameter cb_pkg::cb_cfg_t Cfg = cb_pkg::CbCfgFull,
    // verilator lint_off UNUSEDPARAM
    // Every port is built the same. The number only names the instance.
    parameter int unsigned PortId = 0,
    // verilator lint_on UNUSEDPARAM
    parameter type axi_req_t = cb_pkg::cb_up_req_t,
    parameter type axi_rsp_t = cb_pkg::cb_up_rsp_t
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     ready_i,
    input  axi_req_t                                 axi_req_i,
    output axi_rsp_t                                 axi_rsp_o,
    output logic                                     lreq_valid_o,
    output cb_pkg::cb_lreq_t                         lreq_o,
    output cb_pkg::slice_id_t                        lreq_slice_o,
    output logic              [cb_pkg::NumParts-1:0] lreq_part_o,    // one-hot pid
    output cb_pkg::line_t                            lreq_data_o,
    input  logic                                     lreq_ready_i,
    input  logic                                     rdrsp_valid_i,
    input  cb_pkg::cb_rdrsp_t                        rdrsp_i,
    input  logic                                     wrack_valid_i,
    input  cb_pkg::cb_wrack_t                        wrack_i
);

  // RESET
  logic rst_n;

  cb_rst_stage u_rst_stage (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  import cb_pkg::*;

  localparam int unsigned PageW = 12;  // a legal burst stays in one 4 KiB page
  localparam int unsigned BeatsW = 9;  // 1 .. 256 beats
  localparam int unsigned QueueDepth = 2;
  localparam int unsigned LineBytes = StrbW;
  localparam logic [2:0] MaxSize = 3'(LineOffW);

  typedef logic [PageW-1:0] page_off_t;
  typedef logic [BeatsW-1:0] beats_t;
  typedef logic [PageW-LineOffW-1:0] page_line_t;

  typedef logic [$clog2(QueueDepth)-1:0] queue_ptr_t;

  typedef struct packed {
    cb_lreq_t            req;
    slice_id_t           slice;
    logic [NumParts-1:0] part;
    line_t               data;
  } lreq_entry_t;

  // BURST ARITHMETIC
  function automatic page_off_t size_mask(logic [2:0] size);
    return page_off_t'((PageW'(1) << size) - 1'b1);
  endfunction

  function automatic page_off_t size_bytes(logic [2:0] size);
    return page_off_t'(PageW'(1) << size);
  endfunction

  // Container of a WRAP burst minus one. Legal lengths are powers of two.
  function automatic page_off_t wrap_mask(logic [3:0] len, logic [2:0] size);
    return page_off_t'((page_off_t'(len) << size) | size_mask(size));
  endfunction

  // Reserved burst type, a beat wider than the bus, a WRAP of a length other
  // than 2, 4, 8 or 16 beats or from an unaligned start, or an INCR burst
  // whose last beat lies past its 4 KiB page.
  function automatic logic burst_bad(logic [1:0] burst, logic [2:0] size, logic [7:0] len,
                                     page_off_t offset);
    logic                       wrap_ok;
    page_off_t                  aligned;
    logic      [PageW+BeatsW:0] last_beat;
    wrap_ok = ((len == 8'd1) || (len == 8'd3) || (len == 8'd7) || (len == 8'd15)) &&
        ((offset & size_mask(size)) == '0);
    aligned = offset & ~size_mask(size);
    last_beat = (PageW + BeatsW + 1)'(aligned) + ((PageW + BeatsW + 1)'(len) << size);
    return (burst == BurstReserved) || (size > MaxSize) || ((burst == BurstWrap) && !wrap_ok) ||
        ((burst == BurstIncr) && (last_beat >> PageW) != '0);
  endfunction

  // A good INCR burst, or a good WRAP burst over more than one line
  function automatic logic burst_spans(logic [1:0] burst, logic [2:0] size, logic [7:0] len,
                                       page_off_t offset);
    return !burst_bad(burst, size, len, offset) &&
        ((burst == BurstIncr) ||
         ((burst == BurstWrap) && ((wrap_mask(len[3:0], size) >> LineOffW) != '0)));
  endfunction

  // Line after the given one. A WRAP burst goes back to the start of its container.
  function automatic page_line_t next_line(page_line_t line, logic [1:0] burst, logic [2:0] size,
                                           logic [3:0] len);
    page_line_t line_mask;
    line_mask = page_line_t'(wrap_mask(len, size) >> LineOffW);
    return (burst == BurstWrap) ? ((line & ~line_mask) | ((line + 1'b1) & line_mask)) : line + 1'b1;
  endfunction

  // The beat at this offset is the last one of its line.
  function automatic logic line_end(logic [LineOffW-1:0] offset, logic [2:0] size);
    return &(offset | LineOffW'(size_mask(size)));
  endfunction

  // FIRST SPLIT
  // The split of a burst's first line, or its first W beat, is formed as the
  // request enters its address queue, so the pop and the order lists read
  // registers only. Every later line starts at a line boundary.
  typedef struct packed {
    logic       bad;
    logic       last;   // the first line is the last
    logic [7:0] beats;  // beats of the first line minus one
    beats_t     rest;   // beats after the first line
    page_line_t next;   // line of the second line
  } read_split_t;

  typedef struct packed {
    logic bad;
    logic spans;
    logic last;    // a single beat
    logic closes;  // the first beat closes its line
  } write_split_t;

  function automatic read_split_t read_first(page_off_t addr, logic [1:0] burst, logic [2:0] size,
                                             logic [7:0] len);
    read_split_t                split;
    logic        [LineOffW-1:0] offset;
    logic        [  LineOffW:0] line_rest;
    beats_t                     to_end;
    beats_t                     total;
    beats_t                     first;
    offset      = addr[LineOffW-1:0] & ~LineOffW'(size_mask(size));
    line_rest   = (LineOffW + 1)'(LineBytes) - {1'b0, offset};
    to_end      = BeatsW'(line_rest >> size);
    total       = BeatsW'(len) + 1'b1;
    split.bad   = burst_bad(burst, size, len, addr);
    split.last  = !burst_spans(burst, size, len, addr) || (total <= to_end);
    first       = split.last ? total : to_end;
    split.beats = 8'(first - 1'b1);
    split.rest  = total - first;
    split.next  = next_line(addr[PageW-1:LineOffW], burst, size, len[3:0]);
    return split;
  endfunction

  function automatic write_split_t write_first(page_off_t addr, logic [1:0] burst, logic [2:0] size,
                                               logic [7:0] len);
    write_split_t split;
    split.bad    = burst_bad(burst, size, len, addr);
    split.spans  = burst_spans(burst, size, len, addr);
    split.last   = len == '0;
    split.closes = split.last || (split.spans && line_end(addr[LineOffW-1:0], size));
    return split;
  endfunction

  // ADDRESS QUEUES
  // verilator lint_off UNUSEDSIGNAL
  // Lock, cache, protection, QoS and region are accepted and not used.
  cb_up_ax_t ar_head;
  cb_up_ax_t aw_head;
  // verilator lint_on UNUSEDSIGNAL
  logic      ar_empty;
  logic      ar_full;
  logic      ar_pop;
  logic      aw_empty;
  logic      aw_full;
  logic      aw_pop;
  logic      ar_ready;
  logic      aw_ready;

  assign ar_ready = ready_i && !ar_full;
  assign aw_ready = ready_i && !aw_full;

  // verilator lint_off PINCONNECTEMPTY
  // The queue counts are not needed.
  cb_fifo #(
      .T    (cb_up_ax_t),
      .Depth(QueueDepth)
  ) u_ar_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .push_i (axi_req_i.ar_valid && ar_ready),
      .data_i (axi_req_i.ar),
      .full_o (ar_full),
      .pop_i  (ar_pop),
      .data_o (ar_head),
      .empty_o(ar_empty),
      .count_o()
  );

  cb_fifo #(
      .T    (cb_up_ax_t),
      .Depth(QueueDepth)
  ) u_aw_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .push_i (axi_req_i.aw_valid && aw_ready),
      .data_i (axi_req_i.aw),
      .full_o (aw_full),
      .pop_i  (aw_pop),
      .data_o (aw_head),
      .empty_o(aw_empty),
      .count_o()
  );

  // NEXT HEAD IDS AND FIRST SPLITS
  // The order lists compare the ID of the next allocation a cycle ahead, so
  // each address queue's IDs are kept again here. Both possible heads of the
  // next cycle are offered, because the pop is known late.
  logic         [QueueDepth-1:0][UpIdW-1:0] ar_id_q;
  logic         [QueueDepth-1:0][UpIdW-1:0] aw_id_q;
  read_split_t  [QueueDepth-1:0]            ar_first_q;
  write_split_t [QueueDepth-1:0]            aw_first_q;
  read_split_t                              ar_first_in;
  read_split_t                              rd_first;
  write_split_t                             wr_first;
  queue_ptr_t                               ar_write_q;
  queue_ptr_t                               ar_read_q;
  queue_ptr_t                               aw_write_q;
  queue_ptr_t                               aw_read_q;
  queue_ptr_t                               ar_read_after;
  queue_ptr_t                               aw_read_after;
  logic                                     ar_push;
  logic                                     aw_push;
  logic         [     UpIdW-1:0]            ar_stay_id;
  logic         [     UpIdW-1:0]            ar_pop_id;
  logic         [     UpIdW-1:0]            aw_stay_id;
  logic         [     UpIdW-1:0]            aw_pop_id;

  function automatic queue_ptr_t next_ptr(queue_ptr_t ptr);
    return (ptr == queue_ptr_t'(QueueDepth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  assign ar_push = axi_req_i.ar_valid && ar_ready;
  assign ar_first_in = read_first(
      axi_req_i.ar.addr[PageW-1:0], axi_req_i.ar.burst, axi_req_i.ar.size, axi_req_i.ar.len
  );
  assign aw_push = axi_req_i.aw_valid && aw_ready;
  assign ar_read_after = next_ptr(ar_read_q);
  assign aw_read_after = next_ptr(aw_read_q);
  assign ar_stay_id = (ar_push && (ar_write_q == ar_read_q)) ? axi_req_i.ar.id : ar_id_q[ar_read_q];
  assign ar_pop_id = (ar_push && (ar_write_q == ar_read_after)) ? axi_req_i.ar.id :
      ar_id_q[ar_read_after];
  assign aw_stay_id = (aw_push && (aw_write_q == aw_read_q)) ? axi_req_i.aw.id : aw_id_q[aw_read_q];
  assign aw_pop_id = (aw_push && (aw_write_q == aw_read_after)) ? axi_req_i.aw.id :
      aw_id_q[aw_read_after];

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      ar_write_q <= '0;
      ar_read_q  <= '0;
      aw_write_q <= '0;
      aw_read_q  <= '0;
    end else begin
      if (ar_push) ar_write_q <= next_ptr(ar_write_q);
      if (aw_push) aw_write_q <= next_ptr(aw_write_q);
      if (ar_pop) ar_read_q <= ar_read_after;
      if (aw_pop) aw_read_q <= aw_read_after;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ar_push) begin
      ar_id_q[ar_write_q] <= axi_req_i.ar.id;
      ar_first_q[ar_write_q] <= ar_first_in;
    end
    if (aw_push) begin
      aw_id_q[aw_write_q] <= axi_req_i.aw.id;
      aw_first_q[aw_write_q] <= write_first(
          axi_req_i.aw.addr[PageW-1:0], axi_req_i.aw.burst, axi_req_i.aw.size, axi_req_i.aw.len
      );
    end
  end

  assign rd_first = ar_first_q[ar_read_q];
  assign wr_first = aw_first_q[aw_read_q];

  // BAD FLAG OF THE NEXT AR HEAD
  // The arbitration takes the head's bad flag from a register of its own,
  // because the flag of the head's split drives every reorder-buffer entry and
  // that fan-out held up the write grant.
  logic       rd_bad_q;
  queue_ptr_t ar_read_next;
  logic       ar_next_bad;

  assign ar_read_next = ar_pop ? ar_read_after : ar_read_q;
  assign ar_next_bad = (ar_push && (ar_write_q == ar_read_next)) ? ar_first_in.bad :
      ar_first_q[ar_read_next].bad;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      rd_bad_q <= 1'b0;
    end else begin
      rd_bad_q <= ar_next_bad;
    end
  end

  // LINE REQUEST QUEUE
  logic        lreq_full;
  logic        lreq_empty;
  logic        rd_push;
  logic        wr_push;
  lreq_entry_t lreq_in;
  lreq_entry_t lreq_head;

  cb_fifo #(
      .T    (lreq_entry_t),
      .Depth(QueueDepth)
  ) u_lreq_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .push_i (rd_push || wr_push),
      .data_i (lreq_in),
      .full_o (lreq_full),
      .pop_i  (lreq_valid_o && lreq_ready_i),
      .data_o (lreq_head),
      .empty_o(lreq_empty),
      .count_o()
  );

  // verilator lint_on PINCONNECTEMPTY

  assign lreq_valid_o = !lreq_empty;
  assign lreq_o       = lreq_head.req;
  assign lreq_slice_o = lreq_head.slice;
  assign lreq_part_o  = lreq_head.part;
  assign lreq_data_o  = lreq_head.data;

  // READ SPLIT
  // The head of the AR queue is split in place, one line per cycle. Every
  // line takes a reorder-buffer entry, and a bad burst takes one entry for
  // all its beats and sends nothing. The line after the one sent is split
  // into the split registers in the same cycle.
  logic             rd_started_q;
  page_line_t       rd_line_q;
  page_line_t       rd_next_q;
  logic             rd_last_q;
  logic       [7:0] rd_beats_q;
  beats_t           rd_rest_q;
  page_line_t       rd_line;
  page_line_t       rd_next;
  logic             rd_bad;
  logic       [7:0] rd_beats;  // minus one
  logic             rd_last_line;
  beats_t           rd_rest;
  beats_t           line_beats;
  logic             after_last;
  beats_t           after_beats;
  logic             rob_ready;
  rob_tag_t         rob_tag;
  logic             rd_want;
  logic             rd_grant;
  logic             rd_go;

  assign rd_bad       = rd_first.bad;
  assign rd_line      = rd_started_q ? rd_line_q : ar_head.addr[PageW-1:LineOffW];
  assign rd_next      = rd_started_q ? rd_next_q : rd_first.next;
  assign rd_last_line = rd_started_q ? rd_last_q : rd_first.last;
  assign rd_beats     = rd_started_q ? rd_beats_q : rd_first.beats;
  assign rd_rest      = rd_started_q ? rd_rest_q : rd_first.rest;

  // Split of the following line
  assign line_beats   = BeatsW'(7'(LineBytes) >> ar_head.size);
  assign after_last   = rd_rest <= line_beats;
  assign after_beats  = after_last ? rd_rest : line_beats;

  assign rd_want      = !ar_empty && rob_ready && !rd_bad_q;
  assign rd_go        = !ar_empty && rob_ready && (rd_bad || rd_grant);
  assign rd_push      = rd_go && !rd_bad;
  assign ar_pop       = rd_go && rd_last_line;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      rd_started_q <= 1'b0;
      rd_line_q    <= '0;
      rd_next_q    <= '0;
      rd_last_q    <= 1'b0;
      rd_beats_q   <= '0;
      rd_rest_q    <= '0;
    end else if (rd_go) begin
      rd_started_q <= !rd_last_line;
      rd_line_q    <= rd_next;
      rd_next_q    <= next_line(rd_next, ar_head.burst, ar_head.size, ar_head.len[3:0]);
      rd_last_q    <= after_last;
      rd_beats_q   <= 8'(after_beats - 1'b1);
      rd_rest_q    <= rd_rest - after_beats;
    end
  end

  // WRITE MERGE
  // W beats of the burst at the head of the AW queue are merged into a line
  // image. A line leaves with the beat that closes it, so a W beat that
  // closes a line is taken only with a free line-request slot. Whether the
  // next beat ends its burst or closes its line is registered with the beat
  // before it.
  logic      wr_started_q;
  page_off_t wr_addr_q;
  beats_t    wr_left_q;
  logic      wr_last_q;
  logic      wr_closes_q;
  rob_tag_t  wr_tag_q;
  line_t     acc_data_q;
  strb_t     acc_mask_q;
  page_off_t wr_addr;
  beats_t    wr_left;
  rob_tag_t  wr_tag;
  logic      wr_bad;
  page_off_t wr_aligned;
  page_off_t wr_wrap_mask;
  page_off_t wr_incr;
  page_off_t wr_next;
  logic      wr_last_beat;
  logic      wr_closes;
  logic      after_last_beat;
  strb_t     wr_lanes;
  strb_t     beat_mask;
  line_t     merged_data;
  strb_t     merged_mask;
  logic      wtrack_ready;
  rob_tag_t  wtrack_tag;
  logic      wr_can_take;
  logic      wr_want;
  logic      wr_grant;
  logic      w_ready;
  logic      w_take;

  assign wr_addr = wr_started_q ? wr_addr_q : aw_head.addr[PageW-1:0];
  assign wr_left = wr_started_q ? wr_left_q : BeatsW'(aw_head.len) + 1'b1;
  assign wr_tag = wr_started_q ? wr_tag_q : wtrack_tag;
  assign wr_bad = wr_first.bad;
  assign wr_aligned = wr_addr & ~size_mask(aw_head.size);
  assign wr_wrap_mask = wrap_mask(aw_head.len[3:0], aw_head.size);
  assign wr_incr = wr_aligned + size_bytes(aw_head.size);

  always_comb begin
    unique case (aw_head.burst)
      BurstFixed: wr_next = wr_addr;
      BurstWrap:  wr_next = (wr_aligned & ~wr_wrap_mask) | (wr_incr & wr_wrap_mask);
      default:    wr_next = wr_incr;
    endcase
  end

  assign wr_last_beat    = wr_started_q ? wr_last_q : wr_first.last;
  assign wr_closes       = wr_started_q ? wr_closes_q : wr_first.closes;
  assign after_last_beat = wr_left == BeatsW'(2);

  // Lanes from the beat address up to the end of its aligned beat
  always_comb begin
    for (int unsigned lane = 0; lane < LineBytes; lane++) begin
      wr_lanes[lane] = (7'(lane) >= {1'b0, wr_addr[LineOffW-1:0]}) &&
          (7'(lane) < ({1'b0, wr_aligned[LineOffW-1:0]} + 7'(size_bytes(aw_head.size))));
    end
  end

  assign beat_mask   = axi_req_i.w.strb & wr_lanes;
  assign merged_mask = acc_mask_q | beat_mask;

  always_comb begin
    for (int unsigned lane = 0; lane < LineBytes; lane++) begin
      merged_data[lane*8+:8] = beat_mask[lane] ? axi_req_i.w.data[lane*8+:8] : acc_data_q[lane*8+:8];
    end
  end

  assign wr_can_take = ready_i && !aw_empty && (wr_started_q || wtrack_ready);
  assign wr_want     = wr_can_take && axi_req_i.w_valid && wr_closes && !wr_bad;
  assign w_ready     = wr_can_take && (!wr_closes || wr_bad || wr_grant);
  assign w_take      = w_ready && axi_req_i.w_valid;
  assign wr_push     = w_take && wr_closes && !wr_bad && (merged_mask != '0);
  assign aw_pop      = w_take && wr_last_beat;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      wr_started_q <= 1'b0;
      wr_addr_q    <= '0;
      wr_left_q    <= '0;
      wr_last_q    <= 1'b0;
      wr_closes_q  <= 1'b0;
      wr_tag_q     <= '0;
      acc_mask_q   <= '0;
    end else if (w_take) begin
      wr_started_q <= !wr_last_beat;
      wr_addr_q <= wr_next;
      wr_left_q <= wr_left - 1'b1;
      wr_last_q <= after_last_beat;
      wr_closes_q <= after_last_beat || (wr_first.spans && line_end(
          wr_next[LineOffW-1:0], aw_head.size
      ));
      wr_tag_q <= wr_tag;
      acc_mask_q <= wr_closes ? '0 : merged_mask;
    end
  end

  always_ff @(posedge clk_i) begin
    if (w_take) begin
      acc_data_q <= merged_data;
    end
  end

  // REQUEST ARBITRATION
  // Reads and writes take turns when both have a line ready.
  logic prio_write_q;

  assign wr_grant = !lreq_full && wr_want && (!rd_want || prio_write_q);
  assign rd_grant = !lreq_full && rd_want && !wr_grant;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      prio_write_q <= 1'b0;
    end else if (rd_want && wr_want && !lreq_full) begin
      prio_write_q <= !prio_write_q;
    end
  end

  always_comb begin
    lreq_in.req.write = wr_push;
    lreq_in.req.stash = wr_push && aw_head.user[PidW];
    lreq_in.req.pid = wr_push ? aw_head.user[PidW-1:0] : ar_head.user[PidW-1:0];
    lreq_in.req.line  = wr_push ? {aw_head.addr[AddrW-1:PageW], wr_addr[PageW-1:LineOffW]} :
        {ar_head.addr[AddrW-1:PageW], rd_line};
    lreq_in.req.mask = wr_push ? merged_mask : '0;
    lreq_in.req.tag = wr_push ? wr_tag : rob_tag;
    lreq_in.data = merged_data;
    lreq_in.slice = slice_of(lreq_in.req.line);
    lreq_in.part = NumParts'(1) << lreq_in.req.pid;
  end

  // REORDER BUFFER AND WRITE TRACKER
  cb_up_r_t r_beat;
  logic     r_valid;
  cb_up_b_t b_resp;
  logic     b_valid;

  cb_port_rob #(
      .Cfg(Cfg)
  ) u_rob (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .alloc_i      (rd_go),
      .alloc_id_i   (ar_head.id),
      .stay_id_i    (ar_stay_id),
      .pop_id_i     (ar_pop_id),
      .pop_i        (ar_pop),
      .alloc_beats_i(rd_beats),
      .alloc_last_i (rd_last_line),
      .alloc_err_i  (rd_bad),
      .alloc_ready_o(rob_ready),
      .alloc_tag_o  (rob_tag),
      .rdrsp_valid_i(rdrsp_valid_i),
      .rdrsp_i      (rdrsp_i),
      .r_valid_o    (r_valid),
      .r_o          (r_beat),
      .r_ready_i    (axi_req_i.r_ready)
  );

  cb_port_wtrack #(
      .Cfg(Cfg)
  ) u_wtrack (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .alloc_i      (w_take && !wr_started_q),
      .alloc_id_i   (aw_head.id),
      .stay_id_i    (aw_stay_id),
      .pop_id_i     (aw_pop_id),
      .pop_i        (aw_pop),
      .alloc_err_i  (wr_bad),
      .alloc_ready_o(wtrack_ready),
      .alloc_tag_o  (wtrack_tag),
      .sent_i       (wr_push),
      .closed_i     (w_take && wr_last_beat),
      .burst_tag_i  (wr_tag),
      .wrack_valid_i(wrack_valid_i),
      .wrack_i      (wrack_i),
      .b_valid_o    (b_valid),
      .b_o          (b_resp),
      .b_ready_i    (axi_req_i.b_ready)
  );

  // AXI RESPONSE
  always_comb begin
    axi_rsp_o          = '0;
    axi_rsp_o.aw_ready = aw_ready;
    axi_rsp_o.w_ready  = w_ready;
    axi_rsp_o.b        = b_resp;
    axi_rsp_o.b_valid  = b_valid;
    axi_rsp_o.ar_ready = ar_ready;
    axi_rsp_o.r        = r_beat;
    axi_rsp_o.r_valid  = r_valid;
  end

  // ASSERTIONS

  // Upstream handshakes
  aw_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      axi_req_i.aw_valid && !aw_ready |=> axi_req_i.aw_valid && $stable(
      axi_req_i.aw
  ));

  w_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      axi_req_i.w_valid && !w_ready |=> axi_req_i.w_valid && $stable(
      axi_req_i.w
  ));

  ar_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      axi_req_i.ar_valid && !ar_ready |=> axi_req_i.ar_valid && $stable(
      axi_req_i.ar
  ));

  no_ready_behind_reset_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      !ready_i |-> !aw_ready && !w_ready && !ar_ready);

  wlast_matches_len_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      w_take |-> axi_req_i.w.last == wr_last_beat);

  ar_shadow_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      !ar_empty |-> ar_id_q[ar_read_q] == ar_head.id);

  aw_shadow_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      !aw_empty |-> aw_id_q[aw_read_q] == aw_head.id);

  // Line requests
  lreq_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      lreq_valid_o && !lreq_ready_i |=> lreq_valid_o && $stable(
      lreq_o
  ) && $stable(
      lreq_data_o
  ));

  one_push_per_cycle_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) !(rd_push && wr_push));

  push_has_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) rd_push || wr_push |-> !lreq_full);

  write_mask_nonzero_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      lreq_valid_o && lreq_o.write |-> lreq_o.mask != '0);

  read_progress_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) rd_started_q |-> !ar_empty);

  read_bad_early_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) !ar_empty |-> rd_bad_q == rd_bad);

  read_last_line_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      !ar_empty |-> rd_last_line == (rd_rest == '0));

  later_line_beats_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      rd_started_q |-> BeatsW'(rd_beats_q) < line_beats);

  write_progress_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      wr_started_q |-> !aw_empty && wr_left_q != '0);

  write_last_beat_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      !aw_empty |-> wr_last_beat == (wr_left == BeatsW'(1)));

  // A beat of a good burst closes its line exactly where the next beat's line differs.
  write_closes_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      !aw_empty && !wr_bad |->
      wr_closes == (wr_last_beat || (wr_next[PageW-1:LineOffW] != wr_addr[PageW-1:LineOffW])));

endmodule
