// D3 merge of write data into the line read at D1, pointer checks and re-encoding.
module cb_data_merge
  import cb_pkg::*;
#(
    localparam int unsigned WordW     = DataW / WordsPerLine,
    localparam int unsigned WordCodeW = WordW + secded_check_width(WordW),
    localparam int unsigned LineCodeW = WordCodeW * WordsPerLine,
    localparam int unsigned RptrW     = $bits(cb_rptr_t),
    localparam int unsigned RptrCodeW = RptrW + secded_check_width(RptrW)
) (
    // Only the kind, mask, write data, flags, tag locations and dirty bit of the op are used.
    // verilator lint_off UNUSEDSIGNAL
    input  cb_pipe_t                    op_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                        read_hit_i,
    input  logic                        write_hit_i,
    input  logic                        reloc_i,
    input  logic                        install_i,
    input  logic                        evicts_i,
    input  logic                        frees_i,            // SAE victim of an install or drop
    input  logic                        maint_i,            // maintenance op at D3
    input  line_t                       data_i,             // line as read at D1
    input  logic     [WordsPerLine-1:0] bad_i,              // uncorrectable words of data_i
    input  cb_rptr_t                    rptr_i,
    input  logic                        rptr_bad_i,
    output logic                        hit_rptr_ok_o,
    output logic                        hit_drop_o,         // a refused hit frees its line
    output logic                        sae_rptr_ok_o,
    output logic                        victim_live_o,
    output logic                        maint_found_o,      // maintenance finds its line resident
    output logic                        maint_frees_o,
    output logic                        write_lost_o,       // a write hit whose data was lost
    output logic     [WordsPerLine-1:0] merge_bad_o,        // bad words a partial write merges into
    output logic     [WordsPerLine-1:0] poison_o,
    output logic                        write_data_o,
    output logic                        write_main_rptr_o,
    output logic                        write_sae_rptr_o,
    output line_t                       write_value_o,
    output logic     [   LineCodeW-1:0] write_code_o,
    output cb_rptr_t                    main_rptr_o,
    output logic     [   RptrCodeW-1:0] main_rptr_code_o
);

  localparam int unsigned ByteW = 8;
  localparam int unsigned WordBytes = WordW / ByteW;
  localparam logic [WordCodeW-1:0] PoisonPattern = WordCodeW'(SecdedPoisonMask) << WordW;

  // POINTER CHECKS
  assign hit_rptr_ok_o = !rptr_bad_i && rptr_i.valid && (rptr_i.loc == op_i.hit_loc);
  assign sae_rptr_ok_o = !rptr_bad_i && rptr_i.valid && (rptr_i.loc == op_i.sae_loc);
  assign victim_live_o = !rptr_bad_i && rptr_i.valid;

  // A refused hit whose pointer reads as free leaves the line alone, because
  // an older refused hit of the same line has freed it already.
  assign hit_drop_o = (read_hit_i || write_hit_i || reloc_i) && !hit_rptr_ok_o &&
      (rptr_bad_i || rptr_i.valid);

  // The line is resident, and by address it is the one that hit
  logic maint_keep;  // CLEAN: the line stays, clean

  assign maint_found_o = maint_i && victim_live_o &&
      (op_i.op.kind != OpMaintAddr || rptr_i.loc == op_i.hit_loc);
  assign maint_keep = op_i.op.mop == MaintClean;
  assign maint_frees_o = maint_found_o && !maint_keep;

  // A write hit whose data the crossbar could not correct stores nothing and
  // leaves the dirty bit alone, so the line keeps its old contents.
  assign write_lost_o = write_hit_i && op_i.wd_lost;

  // MERGE
  logic  [WordsPerLine-1:0] word_touched;
  logic  [WordsPerLine-1:0] word_full;
  line_t                    merged;

  always_comb begin
    for (int unsigned w = 0; w < WordsPerLine; w++) begin
      word_touched[w] = |op_i.op.mask[w*WordBytes+:WordBytes];
      word_full[w]    = &op_i.op.mask[w*WordBytes+:WordBytes];
    end
    for (int unsigned b = 0; b < StrbW; b++) begin
      merged[b*ByteW+:ByteW] = op_i.op.mask[b] ? op_i.wdata[b*ByteW+:ByteW]
                                               : data_i[b*ByteW+:ByteW];
    end
  end

  // A bad word that the write does not cover entirely is written with the
  // poison pattern, so that its error stays visible to later reads.
  assign merge_bad_o = write_lost_o ? '0 : (bad_i & word_touched & ~word_full);
  assign poison_o    = write_hit_i ? (bad_i & ~word_full) : (install_i ? op_i.poison : '0);

  // WRITES
  always_comb begin
    write_data_o      = 1'b0;
    write_main_rptr_o = 1'b0;
    write_sae_rptr_o  = frees_i && sae_rptr_ok_o;
    write_value_o     = op_i.wdata;
    main_rptr_o       = '0;
    // A line that is already dirty keeps its reverse pointer, so a stream of
    // write hits to one cluster needs no pointer write after the first.
    if (write_hit_i && hit_rptr_ok_o && !write_lost_o) begin
      write_data_o      = 1'b1;
      write_main_rptr_o = !rptr_i.dirty;
      write_value_o     = merged;
      main_rptr_o       = '{valid: 1'b1, dirty: 1'b1, loc: op_i.hit_loc};
    end else if (hit_drop_o) begin
      write_main_rptr_o = 1'b1;
    end else if (reloc_i && hit_rptr_ok_o) begin
      write_main_rptr_o = 1'b1;
      main_rptr_o       = '{valid: 1'b1, dirty: rptr_i.dirty, loc: op_i.ins_loc};
    end else if (install_i) begin
      write_data_o      = 1'b1;
      write_main_rptr_o = 1'b1;
      main_rptr_o       = '{valid: 1'b1, dirty: op_i.op.dirty, loc: op_i.ins_loc};
    end else if (evicts_i) begin
      write_main_rptr_o = 1'b1;
    end else if (maint_found_o && maint_keep) begin
      write_main_rptr_o = rptr_i.dirty;
      main_rptr_o       = '{valid: 1'b1, dirty: 1'b0, loc: rptr_i.loc};
    end else if (maint_found_o) begin
      write_main_rptr_o = 1'b1;
    end
  end

  // ENCODE
  for (genvar w = 0; w < WordsPerLine; w++) begin : g_encode
    logic [WordCodeW-1:0] code;

    cb_secded_enc #(
        .DataWidth(WordW)
    ) u_enc (
        .data_i(write_value_o[w*WordW+:WordW]),
        .code_o(code)
    );

    assign write_code_o[w*WordCodeW+:WordCodeW] = poison_o[w] ? (code ^ PoisonPattern) : code;
  end

  cb_secded_enc #(
      .DataWidth(RptrW)
  ) u_rptr_enc (
      .data_i(main_rptr_o),
      .code_o(main_rptr_code_o)
  );

  // ASSERTIONS
  always_comb begin
    assert final (!(write_data_o && !(write_hit_i || install_i)));
    assert final (!(|poison_o) || write_hit_i || install_i);
    assert final ($onehot0({read_hit_i, write_hit_i, reloc_i, install_i, evicts_i, maint_i}));
    assert final (!(write_lost_o && write_data_o));
  end

endmodule
