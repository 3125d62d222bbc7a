// Fill, write and victim buffers of the MSHRs, in RAM with SECDED words and no write mask.
module cb_mshr_buf
  import cb_pkg::*;
#(
    parameter cb_cfg_t Cfg = CbCfgFull,
    localparam int unsigned Entries = Cfg.NumMshr,
    localparam int unsigned IdxW = (Entries > 1) ? $clog2(Entries) : 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic hold_back_i,
    // K1 reads and the write they lead to at D1
    input logic k1_wbuf_read_i,
    input logic k1_fill_read_i,
    input logic [IdxW-1:0] k1_idx_i,
    input logic k1_write_i,  // the op commits a write into the write buffer
    input logic k1_alloc_i,  // the op allocated its entry, else its bytes go over the old line
    input logic [IdxW-1:0] k1_write_idx_i,
    input strb_t k1_mask_i,
    input strb_t k1_held_mask_i,  // bytes the MSHR held before this write
    input strb_t k1_inst_mask_i,  // written bytes of an installing MSHR
    input line_t d1_wdata_i,  // the op's own bytes, held in the K register
    input logic d1_lost_i,  // the op's bytes were lost and are not written
    output line_t d1_line_o,  // line of the install in D1
    output line_words_t d1_bad_o,
    output logic d1_first_o,  // the install entered D1 at the last edge
    output logic d1_corr_o,  // valid in the first D1 cycle
    output logic d1_merge_bad_o,  // the write lands in part of a damaged word
    output logic [Entries-1:0] busy_o,  // a D1 write into the line is pending
    // fills and victims
    input logic fill_we_i,
    input logic [IdxW-1:0] fill_idx_i,
    input line_t fill_data_i,
    input logic victim_we_i,
    input logic [IdxW-1:0] victim_idx_i,
    input line_t victim_data_i,
    // answers to merged reads, one cycle after the grant
    input logic ans_req_i,
    input logic [IdxW-1:0] ans_idx_i,
    output logic ans_gnt_o,
    input strb_t ans_mask_i,
    output line_t ans_line_o,
    output logic ans_bad_o,
    output logic ans_corr_o,
    // memory writes, one cycle after the grant
    input logic mw_req_i,
    input logic mw_victim_i,
    input logic [IdxW-1:0] mw_idx_i,
    output logic mw_gnt_o,
    input strb_t mw_mask_i,  // bytes the offered line carries
    output line_t mw_line_o,
    output logic mw_bad_o,
    output logic mw_corr_o
);

  // RESET
  logic rst_n;

  cb_rst_stage u_rst_stage (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  localparam int unsigned WordW = DataW / WordsPerLine;
  localparam int unsigned WordBytes = WordW / 8;
  localparam int unsigned WordCodeW = WordW + secded_check_width(WordW);
  localparam int unsigned LineCodeW = WordCodeW * WordsPerLine;
  localparam logic [WordCodeW-1:0] PoisonPattern = WordCodeW'(SecdedPoisonMask) << WordW;

  logic advance;
  logic k1_merge;

  assign advance  = !hold_back_i;
  assign k1_merge = !k1_alloc_i;

  function automatic line_t over(strb_t mask, line_t top, line_t bottom);
    line_t line;
    for (int b = 0; b < StrbW; b++) begin
      line[8*b+:8] = mask[b] ? top[8*b+:8] : bottom[8*b+:8];
    end
    return line;
  endfunction

  function automatic line_words_t words_touched(strb_t mask);
    line_words_t flags;
    for (int w = 0; w < WordsPerLine; w++) flags[w] = |mask[w*WordBytes+:WordBytes];
    return flags;
  endfunction

  function automatic line_words_t words_full(strb_t mask);
    line_words_t flags;
    for (int w = 0; w < WordsPerLine; w++) flags[w] = &mask[w*WordBytes+:WordBytes];
    return flags;
  endfunction

  // Words of a line made from the top bytes of mask over the bottom line
  function automatic line_words_t words_over(strb_t mask, line_words_t top, line_words_t bottom);
    return (top & words_touched(mask)) | (bottom & ~words_full(mask));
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
  line_words_t wbuf_bad;
  line_words_t fill_bad;
  line_words_t victim_bad;
  line_words_t wbuf_corr;
  line_words_t fill_corr;
  line_words_t victim_corr;
  logic ans_read_q;  // the answer line is on the RAM outputs

  assign ans_ok    = ans_req_i && !k1_wbuf_read_i && !k1_fill_read_i;
  assign mw_wbuf   = mw_req_i && !mw_victim_i && !k1_wbuf_read_i;
  assign contend   = ans_ok && mw_wbuf;
  assign ans_gnt_o = ans_ok && (!contend || !turn_q);
  assign mw_gnt_o  = mw_req_i && (mw_victim_i || (!k1_wbuf_read_i && !ans_gnt_o));

  assign wbuf_re = k1_wbuf_read_i || ans_gnt_o || (mw_gnt_o && !mw_victim_i);
  assign wbuf_raddr = k1_wbuf_read_i ? k1_idx_i : (ans_gnt_o ? ans_idx_i : mw_idx_i);
  assign fill_re = k1_fill_read_i || ans_gnt_o;
  assign fill_raddr = k1_fill_read_i ? k1_idx_i : ans_idx_i;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      turn_q      <= 1'b0;
      mw_victim_q <= 1'b0;
      ans_read_q  <= 1'b0;
    end else begin
      if (contend) turn_q <= !turn_q;
      if (mw_gnt_o) mw_victim_q <= mw_victim_i;
      ans_read_q <= ans_gnt_o;
    end
  end

  assign ans_line_o = over(ans_mask_i, wbuf_rdata, fill_rdata);
  assign ans_bad_o  = ans_read_q && (|words_over(ans_mask_i, wbuf_bad, fill_bad));
  assign ans_corr_o = ans_read_q && (|words_over(ans_mask_i, wbuf_corr, fill_corr));
  assign mw_line_o  = mw_victim_q ? victim_rdata : wbuf_rdata;
  assign mw_bad_o   = mw_victim_q ? (|victim_bad) : (|(wbuf_bad & words_touched(mw_mask_i)));
  assign mw_corr_o  = mw_victim_q ? (|victim_corr) : (|(wbuf_corr & words_touched(mw_mask_i)));

  // D1 READ-MODIFY-WRITE
  // The op ahead writes the write buffer in the cycle that K1 reads it, so a
  // read of the same line is taken from that write's register instead.
  logic                      d1_write_q;
  logic                      d1_merge_q;
  logic        [   IdxW-1:0] d1_idx_q;
  strb_t                     d1_mask_q;
  strb_t                     d1_held_mask_q;
  strb_t                     d1_inst_mask_q;
  logic                      d1_first_q;  // the op entered D1 at the last edge
  logic                      fwd_valid_q;
  logic                      fwd_hit;
  logic        [   IdxW-1:0] fwd_idx_q;
  line_t                     fwd_data_q;
  line_words_t               fwd_bad_q;
  line_t                     old_hold_q;
  line_t                     fill_hold_q;
  line_words_t               old_bad_hold_q;
  line_words_t               fill_bad_hold_q;
  line_t                     old_live;
  line_words_t               old_live_bad;
  line_t                     old_line;
  line_words_t               old_bad;
  line_t                     fill_line;
  line_words_t               fill_line_bad;
  line_t                     old_held;
  line_t                     wbuf_wdata;
  line_words_t               wbuf_poison;
  logic                      wbuf_we;
  logic        [Entries-1:0] busy_q;
  strb_t                     d1_mask;

  assign fwd_hit       = fwd_valid_q && fwd_idx_q == d1_idx_q;
  assign old_live      = fwd_hit ? fwd_data_q : wbuf_rdata;
  assign old_live_bad  = fwd_hit ? fwd_bad_q : wbuf_bad;
  assign old_line      = d1_first_q ? old_live : old_hold_q;
  assign old_bad       = d1_first_q ? old_live_bad : old_bad_hold_q;
  assign fill_line     = d1_first_q ? fill_rdata : fill_hold_q;
  assign fill_line_bad = d1_first_q ? fill_bad : fill_bad_hold_q;
  assign old_held      = d1_merge_q ? over(d1_held_mask_q, old_line, '0) : '0;
  assign d1_mask       = d1_lost_i ? '0 : d1_mask_q;
  assign wbuf_wdata    = over(d1_mask, d1_wdata_i, old_held);
  assign wbuf_we       = advance && d1_write_q;
  assign d1_line_o     = over(d1_inst_mask_q, old_line, fill_line);
  assign d1_bad_o      = words_over(d1_inst_mask_q, old_bad, fill_line_bad);
  assign d1_first_o    = d1_first_q;
  assign d1_corr_o     = !fwd_hit && (|words_over(d1_inst_mask_q, wbuf_corr, fill_corr));

  // Bytes that the MSHR does not hold are written as zero, so that every
  // stored word has check bits over known data. A damaged word keeps the
  // poison pattern while a byte that the MSHR held in it survives the merge.
  always_comb begin
    for (int w = 0; w < WordsPerLine; w++) begin
      wbuf_poison[w] = d1_merge_q && old_bad[w] &&
          (|(d1_held_mask_q[w*WordBytes+:WordBytes] & ~d1_mask[w*WordBytes+:WordBytes]));
    end
  end

  // A write whose bytes share a word that keeps the poison pattern is lost as
  // a partial write into an uncorrectable word of a data line would be.
  assign d1_merge_bad_o = wbuf_we && (|(wbuf_poison & words_touched(d1_mask)));

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      d1_write_q  <= 1'b0;
      d1_first_q  <= 1'b0;
      fwd_valid_q <= 1'b0;
      busy_q      <= '0;
    end else begin
      d1_first_q  <= advance;
      fwd_valid_q <= wbuf_we;
      if (advance) d1_write_q <= k1_write_i;
      if (wbuf_we) busy_q[d1_idx_q] <= 1'b0;
      if (advance && k1_write_i) busy_q[k1_write_idx_i] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      d1_merge_q     <= k1_merge;
      d1_idx_q       <= k1_write_i ? k1_write_idx_i : k1_idx_i;
      d1_mask_q      <= k1_mask_i;
      d1_held_mask_q <= k1_held_mask_i;
      d1_inst_mask_q <= k1_inst_mask_i;
    end
    if (d1_first_q) begin
      old_hold_q      <= old_live;
      fill_hold_q     <= fill_rdata;
      old_bad_hold_q  <= old_live_bad;
      fill_bad_hold_q <= fill_bad;
    end
    if (wbuf_we) begin
      fwd_idx_q  <= d1_idx_q;
      fwd_data_q <= wbuf_wdata;
      fwd_bad_q  <= wbuf_poison;
    end
  end

  assign busy_o = busy_q;

  // CHECK BITS
  logic [LineCodeW-1:0] fill_wcode;
  logic [LineCodeW-1:0] wbuf_wcode;
  logic [LineCodeW-1:0] victim_wcode;
  logic [LineCodeW-1:0] fill_rcode;
  logic [LineCodeW-1:0] wbuf_rcode;
  logic [LineCodeW-1:0] victim_rcode;

  for (genvar w = 0; w < WordsPerLine; w++) begin : g_word
    logic [WordCodeW-1:0] wbuf_code;

    cb_secded_enc #(
        .DataWidth(WordW)
    ) u_fill_enc (
        .data_i(fill_data_i[w*WordW+:WordW]),
        .code_o(fill_wcode[w*WordCodeW+:WordCodeW])
    );

    cb_secded_enc #(
        .DataWidth(WordW)
    ) u_wbuf_enc (
        .data_i(wbuf_wdata[w*WordW+:WordW]),
        .code_o(wbuf_code)
    );

    assign wbuf_wcode[w*WordCodeW+:WordCodeW] = wbuf_poison[w] ? (wbuf_code ^ PoisonPattern) :
        wbuf_code;

    cb_secded_enc #(
        .DataWidth(WordW)
    ) u_victim_enc (
        .data_i(victim_data_i[w*WordW+:WordW]),
        .code_o(victim_wcode[w*WordCodeW+:WordCodeW])
    );

    cb_secded_dec #(
        .DataWidth(WordW)
    ) u_fill_dec (
        .code_i         (fill_rcode[w*WordCodeW+:WordCodeW]),
        .data_o         (fill_rdata[w*WordW+:WordW]),
        .corrected_o    (fill_corr[w]),
        .uncorrectable_o(fill_bad[w])
    );

    cb_secded_dec #(
        .DataWidth(WordW)
    ) u_wbuf_dec (
        .code_i         (wbuf_rcode[w*WordCodeW+:WordCodeW]),
        .data_o         (wbuf_rdata[w*WordW+:WordW]),
        .corrected_o    (wbuf_corr[w]),
        .uncorrectable_o(wbuf_bad[w])
    );

    cb_secded_dec #(
        .DataWidth(WordW)
    ) u_victim_dec (
        .code_i         (victim_rcode[w*WordCodeW+:WordCodeW]),
        .data_o         (victim_rdata[w*WordW+:WordW]),
        .corrected_o    (victim_corr[w]),
        .uncorrectable_o(victim_bad[w])
    );
  end

  // RAMS
  cb_ram_1r1w #(
      .Depth(Entries),
      .Width(LineCodeW)
  ) u_fill_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .we_i   (fill_we_i),
      .waddr_i(fill_idx_i),
      .wdata_i(fill_wcode),
      .re_i   (fill_re),
      .raddr_i(fill_raddr),
      .rdata_o(fill_rcode)
  );

  cb_ram_1r1w #(
      .Depth(Entries),
      .Width(LineCodeW)
  ) u_wbuf_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .we_i   (wbuf_we),
      .waddr_i(d1_idx_q),
      .wdata_i(wbuf_wcode),
      .re_i   (wbuf_re),
      .raddr_i(wbuf_raddr),
      .rdata_o(wbuf_rcode)
  );

  cb_ram_1r1w #(
      .Depth(Entries),
      .Width(LineCodeW)
  ) u_victim_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .we_i   (victim_we_i),
      .waddr_i(victim_idx_i),
      .wdata_i(victim_wcode),
      .re_i   (mw_gnt_o && mw_victim_i),
      .raddr_i(mw_idx_i),
      .rdata_o(victim_rcode)
  );

  // ASSERTIONS
  one_wbuf_reader_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) $onehot0(
      {k1_wbuf_read_i, ans_gnt_o, mw_gnt_o && !mw_victim_i}
  ));

  answer_line_written_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) ans_gnt_o |-> !busy_q[ans_idx_i]);

  memory_write_line_written_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      mw_gnt_o && !mw_victim_i |-> !busy_q[mw_idx_i]);

  write_was_pending_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) wbuf_we |-> busy_q[d1_idx_q]);

endmodule
