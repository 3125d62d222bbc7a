// Fill, write and victim buffers of the MSHRs, in RAM without a write mask.
module cb_mshr_buf
  import cb_pkg::*;
#(
    parameter cb_cfg_t Cfg = CbCfgFull,
    localparam int unsigned Entries = Cfg.NumMshr,
    localparam int unsigned IdxW = (Entries > 1) ? $clog2(Entries) : 1
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                advance_i,
    // K1 reads and the write they lead to at D1
    input  logic                k1_wbuf_read_i,
    input  logic                k1_fill_read_i,
    input  logic  [   IdxW-1:0] k1_idx_i,
    input  logic                k1_write_i,      // the op commits a write into the write buffer
    input  logic                k1_merge_i,      // its bytes go over the old line
    input  logic  [   IdxW-1:0] k1_write_idx_i,
    input  strb_t               k1_mask_i,
    input  strb_t               k1_inst_mask_i,  // written bytes of an installing MSHR
    input  line_t               d1_wdata_i,      // the op's own bytes, held in the K register
    output line_t               d1_line_o,       // line of the install in D1
    output logic  [Entries-1:0] busy_o,          // a D1 write into the line is pending
    // fills and victims
    input  logic                fill_we_i,
    input  logic  [   IdxW-1:0] fill_idx_i,
    input  line_t               fill_data_i,
    input  logic                victim_we_i,
    input  logic  [   IdxW-1:0] victim_idx_i,
    input  line_t               victim_data_i,
    // answers to merged reads, one cycle after the grant
    input  logic                ans_req_i,
    input  logic  [   IdxW-1:0] ans_idx_i,
    output logic                ans_gnt_o,
    input  strb_t               ans_mask_i,
    output line_t               ans_line_o,
    // memory writes, one cycle after the grant
    input  logic                mw_req_i,
    input  logic                mw_victim_i,
    input  logic  [   IdxW-1:0] mw_idx_i,
    output logic                mw_gnt_o,
    output line_t               mw_line_o
);

  function automatic line_t over(strb_t mask, line_t top, line_t bottom);
    line_t line;
    for (int b = 0; b < StrbW; b++) begin
      line[8*b+:8] = mask[b] ? top[8*b+:8] : bottom[8*b+:8];
    end
    return line;
  endfunction

  // READ PORTS
  // K1 goes first. Answers need both line buffers, memory writes the write
  // or victim buffer, and the two take turns on the write buffer.
  logic ans_ok;
  logic mw_wbuf;
  logic contend;
  logic turn_q;  // memory writes win the next contention
  logic mw_victim_q;
  logic wbuf_re;
  logic [IdxW-1:0] wbuf_raddr;
  logic fill_re;
  logic [IdxW-1:0] fill_raddr;
  line_t wbuf_rdata;
  line_t fill_rdata;
  line_t victim_rdata;

  assign ans_ok    = ans_req_i && !k1_wbuf_read_i && !k1_fill_read_i;
  assign mw_wbuf   = mw_req_i && !mw_victim_i && !k1_wbuf_read_i;
  assign contend   = ans_ok && mw_wbuf;
  assign ans_gnt_o = ans_ok && (!contend || !turn_q);
  assign mw_gnt_o  = mw_req_i && (mw_victim_i || (!k1_wbuf_read_i && !ans_gnt_o));

  assign wbuf_re = k1_wbuf_read_i || ans_gnt_o || (mw_gnt_o && !mw_victim_i);
  assign wbuf_raddr = k1_wbuf_read_i ? k1_idx_i : (ans_gnt_o ? ans_idx_i : mw_idx_i);
  assign fill_re = k1_fill_read_i || ans_gnt_o;
  assign fill_raddr = k1_fill_read_i ? k1_idx_i : ans_idx_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_q      <= 1'b0;
      mw_victim_q <= 1'b0;
    end else begin
      if (contend) turn_q <= !turn_q;
      if (mw_gnt_o) mw_victim_q <= mw_victim_i;
    end
  end

  assign ans_line_o = over(ans_mask_i, wbuf_rdata, fill_rdata);
  assign mw_line_o  = mw_victim_q ? victim_rdata : wbuf_rdata;

  // D1 READ-MODIFY-WRITE
  // The op ahead writes the write buffer in the cycle that K1 reads it, so a
  // read of the same line is taken from that write's register instead.
  logic                d1_write_q;
  logic                d1_merge_q;
  logic  [   IdxW-1:0] d1_idx_q;
  strb_t               d1_mask_q;
  strb_t               d1_inst_mask_q;
  logic                d1_first_q;  // the op entered D1 at the last edge
  logic                fwd_valid_q;
  logic  [   IdxW-1:0] fwd_idx_q;
  line_t               fwd_data_q;
  line_t               old_hold_q;
  line_t               fill_hold_q;
  line_t               old_live;
  line_t               old_line;
  line_t               fill_line;
  line_t               wbuf_wdata;
  logic                wbuf_we;
  logic  [Entries-1:0] busy_q;

  assign old_live   = (fwd_valid_q && fwd_idx_q == d1_idx_q) ? fwd_data_q : wbuf_rdata;
  assign old_line   = d1_first_q ? old_live : old_hold_q;
  assign fill_line  = d1_first_q ? fill_rdata : fill_hold_q;
  assign wbuf_wdata = d1_merge_q ? over(d1_mask_q, d1_wdata_i, old_line) : d1_wdata_i;
  assign wbuf_we    = advance_i && d1_write_q;
  assign d1_line_o  = over(d1_inst_mask_q, old_line, fill_line);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d1_write_q  <= 1'b0;
      d1_first_q  <= 1'b0;
      fwd_valid_q <= 1'b0;
      busy_q      <= '0;
    end else begin
      d1_first_q  <= advance_i;
      fwd_valid_q <= wbuf_we;
      if (advance_i) d1_write_q <= k1_write_i;
      if (wbuf_we) busy_q[d1_idx_q] <= 1'b0;
      if (advance_i && k1_write_i) busy_q[k1_write_idx_i] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      d1_merge_q     <= k1_merge_i;
      d1_idx_q       <= k1_write_i ? k1_write_idx_i : k1_idx_i;
      d1_mask_q      <= k1_mask_i;
      d1_inst_mask_q <= k1_inst_mask_i;
    end
    if (d1_first_q) begin
      old_hold_q  <= old_live;
      fill_hold_q <= fill_rdata;
    end
    if (wbuf_we) begin
      fwd_idx_q  <= d1_idx_q;
      fwd_data_q <= wbuf_wdata;
    end
  end

  assign busy_o = busy_q;

  // RAMS
  cb_ram_1r1w #(
      .Depth(Entries),
      .Width(DataW)
  ) u_fill_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (fill_we_i),
      .waddr_i(fill_idx_i),
      .wdata_i(fill_data_i),
      .re_i   (fill_re),
      .raddr_i(fill_raddr),
      .rdata_o(fill_rdata)
  );

  cb_ram_1r1w #(
      .Depth(Entries),
      .Width(DataW)
  ) u_wbuf_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (wbuf_we),
      .waddr_i(d1_idx_q),
      .wdata_i(wbuf_wdata),
      .re_i   (wbuf_re),
      .raddr_i(wbuf_raddr),
      .rdata_o(wbuf_rdata)
  );

  cb_ram_1r1w #(
      .Depth(Entries),
      .Width(DataW)
  ) u_victim_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (victim_we_i),
      .waddr_i(victim_idx_i),
      .wdata_i(victim_data_i),
      .re_i   (mw_gnt_o && mw_victim_i),
      .raddr_i(mw_idx_i),
      .rdata_o(victim_rdata)
  );

  // ASSERTIONS
  one_wbuf_reader_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {k1_wbuf_read_i, ans_gnt_o, mw_gnt_o && !mw_victim_i}
  ));

  answer_line_written_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ans_gnt_o |-> !busy_q[ans_idx_i]);

  memory_write_line_written_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mw_gnt_o && !mw_victim_i |-> !busy_q[mw_idx_i]);

  write_was_pending_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wbuf_we |-> busy_q[d1_idx_q]);

endmodule
