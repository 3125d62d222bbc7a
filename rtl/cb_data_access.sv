// Bank reads and writes of the D stages and the registered bank hold.
module cb_data_access
  import cb_pkg::*;
  import cb_data_pkg::*;
#(
    parameter  cb_cfg_t     Cfg       = CbCfgFull,
    localparam int unsigned Clusters  = Cfg.Clusters,
    localparam int unsigned LineBits  = $clog2(Cfg.LinesPerCluster),
    localparam int unsigned WordW     = DataW / WordsPerLine,
    localparam int unsigned WordCodeW = WordW + secded_check_width(WordW),
    localparam int unsigned LineCodeW = WordCodeW * WordsPerLine,
    localparam int unsigned RptrW     = $bits(cb_rptr_t),
    localparam int unsigned RptrCodeW = RptrW + secded_check_width(RptrW)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic advance_i,
    input logic init_done_i,
    input logic [LineBits-1:0] walk_i,
    // Only the lines and decode fields of the ops are used.
    // verilator lint_off UNUSEDSIGNAL
    input cb_pipe_t k_i,
    input cb_pipe_t d1_i,
    input cb_pipe_t d2_i,
    input cb_pipe_t d3_i,
    // verilator lint_on UNUSEDSIGNAL
    input cb_rptr_t d2_rptr_i,  // D2 pointer after check
    input logic d2_rptr_bad_i,
    input logic write_data_i,  // D3 writes, from the merge
    input logic write_main_rptr_i,
    input logic write_sae_rptr_i,
    input logic [LineCodeW-1:0] write_code_i,
    input logic [RptrCodeW-1:0] main_rptr_code_i,
    input logic [Clusters-1:0] data_pending_i,
    input logic [Clusters-1:0] data_pending_next_i,
    input logic [Clusters-1:0] rptr_pending_i,
    input logic [Clusters-1:0] rptr_pending_next_i,
    input logic track_full_i,
    input logic track_full_next_i,
    output logic [Clusters-1:0] data_read_o,
    output logic [Clusters-1:0] rptr_read_o,
    output logic [Clusters-1:0][LineBits-1:0] read_offset_o,
    output logic [Clusters-1:0] data_write_o,
    output logic [Clusters-1:0][LineBits-1:0] data_write_offset_o,
    output logic [LineCodeW-1:0] data_wdata_o,
    output logic [Clusters-1:0] rptr_write_o,
    output logic [Clusters-1:0][LineBits-1:0] rptr_write_offset_o,
    output logic [Clusters-1:0][RptrCodeW-1:0] rptr_wdata_o,
    output logic [Clusters-1:0] rptr_double_o,  // two pointer writes, one bank
    output logic hold_o
);

  // RESET
  logic rst_n;

  cb_rst_stage u_rst_stage (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  typedef logic [ClusterW-1:0] cluster_t;
  typedef logic [LineBits-1:0] offset_t;

  // verilator lint_off UNUSEDSIGNAL
  function automatic offset_t offset_of(line_idx_t line);
    return line[LineBits-1:0];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  line_idx_t d3_main_line;
  cluster_t  d3_main_cluster;
  cluster_t  d3_sae_cluster;

  assign d3_main_line    = main_line(d3_i);
  assign d3_main_cluster = cluster_of(d3_main_line);
  assign d3_sae_cluster  = cluster_of(d3_i.sae_dline);

  // CLEAR CODES
  // The init walk clears data lines as well, so that no array word is ever
  // read before it is written.
  logic [WordCodeW-1:0] clear_word_code;
  logic [RptrCodeW-1:0] clear_rptr_code;

  cb_secded_enc #(
      .DataWidth(WordW)
  ) u_clear_word_enc (
      .data_i(WordW'(0)),
      .code_o(clear_word_code)
  );

  cb_secded_enc #(
      .DataWidth(RptrW)
  ) u_clear_rptr_enc (
      .data_i(RptrW'(0)),
      .code_o(clear_rptr_code)
  );

  assign data_wdata_o = init_done_i ? write_code_i : {WordsPerLine{clear_word_code}};

  // WRITES DUE
  // A frozen cycle makes the D3 writes that are due, so they are not
  // repeated. After one frozen cycle nothing is left but a second
  // reverse-pointer write into the same bank, which takes one more.
  logic data_done_q;
  logic main_rptr_done_q;
  logic sae_rptr_done_q;
  logic sae_rptr_done_d;
  logic data_due;
  logic main_rptr_due;
  logic sae_rptr_due;
  logic sae_rptr_offered;
  logic same_rptr_bank;

  assign data_due         = write_data_i && !data_done_q;
  assign main_rptr_due    = write_main_rptr_i && !main_rptr_done_q;
  assign sae_rptr_due     = write_sae_rptr_i && !sae_rptr_done_q;
  assign same_rptr_bank   = d3_main_cluster == d3_sae_cluster;
  assign sae_rptr_offered = sae_rptr_due && !(main_rptr_due && same_rptr_bank);
  assign sae_rptr_done_d  = sae_rptr_done_q || sae_rptr_offered || !write_sae_rptr_i;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      data_done_q      <= 1'b0;
      main_rptr_done_q <= 1'b0;
      sae_rptr_done_q  <= 1'b0;
    end else if (advance_i) begin
      data_done_q      <= 1'b0;
      main_rptr_done_q <= 1'b0;
      sae_rptr_done_q  <= 1'b0;
    end else begin
      data_done_q      <= 1'b1;
      main_rptr_done_q <= 1'b1;
      sae_rptr_done_q  <= sae_rptr_done_d;
    end
  end

  // BANK SELECT
  // Each bank has registers of its own for the D1 read and the D3 write address,
  // loaded a stage early, so that the array pins hang off registers with few
  // readers. During the init walk the write address follows walk_i.
  logic    [Clusters-1:0] data_read_d;
  logic    [Clusters-1:0] rptr_read_d;
  logic    [Clusters-1:0] data_read_q;
  logic    [Clusters-1:0] rptr_read_q;
  (* keep = "true" *)offset_t [Clusters-1:0] read_offset_q;  // one per bank, not joined
  (* keep = "true" *)offset_t [Clusters-1:0] write_offset_q;

  always_comb begin
    for (int unsigned c = 0; c < Clusters; c++) begin
      data_read_d[c] = reads_data(k_i) && cluster_of(read_line(k_i)) == cluster_t'(c);
      rptr_read_d[c] = reads_rptr(k_i) && cluster_of(read_line(k_i)) == cluster_t'(c);
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      data_read_q    <= '0;
      rptr_read_q    <= '0;
      read_offset_q  <= '0;
      write_offset_q <= '0;
    end else begin
      if (!init_done_i) begin
        write_offset_q <= {Clusters{walk_i + 1'b1}};
      end else if (advance_i) begin
        write_offset_q <= {Clusters{offset_of(main_line(d2_i))}};
      end
      if (advance_i) begin
        data_read_q   <= data_read_d;
        rptr_read_q   <= rptr_read_d;
        read_offset_q <= {Clusters{offset_of(read_line(k_i))}};
      end
    end
  end

  assign data_read_o         = data_read_q;
  assign rptr_read_o         = rptr_read_q;
  assign read_offset_o       = read_offset_q;
  assign data_write_offset_o = write_offset_q;

  // BANK WRITES
  // The address and data of a pointer write are selected by a register per
  // bank, loaded with the op from its kind and cluster, because
  // write_main_rptr_i comes late from the pointer read at D3. Of the ops that
  // free an SAE victim only an install writes the main pointer, and it always
  // does. The register clears in a frozen cycle, which makes the main write.
  logic                main_writer_d;
  logic [Clusters-1:0] main_slot_d;
  logic [Clusters-1:0] main_slot_q;  // bank takes the main pointer

  assign main_writer_d = is_act(d2_i, ActReadHit) || is_act(d2_i, ActWriteHit) ||
      (is_act(d2_i, ActReloc) && !d2_i.sae) || is_act(d2_i, ActInstall) || evicts(d2_i) ||
      maintains(d2_i);

  always_comb begin
    for (int unsigned c = 0; c < Clusters; c++) begin
      main_slot_d[c] = main_writer_d && cluster_of(main_line(d2_i)) == cluster_t'(c);
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      main_slot_q <= '0;
    end else begin
      main_slot_q <= advance_i ? main_slot_d : '0;
    end
  end

  for (genvar c = 0; c < Clusters; c++) begin : g_write
    logic main_bank;
    logic main_here;
    logic sae_here;

    assign main_bank = d3_main_cluster == cluster_t'(c);
    assign main_here = main_rptr_due && main_bank;
    assign sae_here = sae_rptr_due && d3_sae_cluster == cluster_t'(c);

    assign data_write_o[c] = (data_due && main_bank) || !init_done_i;
    assign rptr_write_o[c] = main_here || sae_here || !init_done_i;
    assign rptr_double_o[c] = main_here && sae_here;

    always_comb begin
      rptr_write_offset_o[c] = offset_of(d3_i.sae_dline);
      rptr_wdata_o[c]        = clear_rptr_code;
      if (!init_done_i) begin
        rptr_write_offset_o[c] = walk_i;
      end else if (main_slot_q[c]) begin
        rptr_write_offset_o[c] = write_offset_q[c];
        rptr_wdata_o[c]        = main_rptr_code_i;
      end
    end
  end

  // HOLD
  // The hold is a register, so it is formed from the state that the D stages,
  // the banks and the tracker will have in the next cycle. The clusters of D3
  // are kept one-hot beside the one-hot bank reads of D1, so a bank conflict
  // is an AND-OR with no cluster select. It assumes that a D3 op of a writing
  // kind writes, and that a full pending entry holds another line, so it can
  // stop a cycle that the bank would have handled. The exact conflicts of the
  // banks are asserted to be covered.
  logic [Clusters-1:0] main_at_d;
  logic [Clusters-1:0] sae_at_d;
  logic                same_cluster_d;
  logic                data_kind_d;
  logic                rptr_kind_d;
  logic                frees_d;
  logic                rptr_pair_d;
  logic                tracks_d;
  logic                d2_hit_drops;  // the hit will clear its line's pointer at D3

  assign d2_hit_drops = d2_i.valid && (d2_i.act inside {ActReadHit, ActWriteHit}) &&
      (d2_rptr_bad_i || (d2_rptr_i.valid && d2_rptr_i.loc != d2_i.hit_loc));

  always_comb begin
    for (int unsigned c = 0; c < Clusters; c++) begin
      main_at_d[c] = cluster_of(main_line(d2_i)) == cluster_t'(c);
      sae_at_d[c]  = cluster_of(d2_i.sae_dline) == cluster_t'(c);
    end
    same_cluster_d = cluster_of(main_line(d2_i)) == cluster_of(d2_i.sae_dline);
    data_kind_d = is_act(d2_i, ActWriteHit) || is_act(d2_i, ActInstall);
    rptr_kind_d = (is_act(d2_i, ActWriteHit) && !d2_rptr_i.dirty) || d2_hit_drops ||
        is_act(d2_i, ActInstall) || (is_act(d2_i, ActReloc) && !d2_i.sae) || evicts(d2_i) ||
        maintains(d2_i);
    frees_d = frees_sae(d2_i);
    rptr_pair_d = is_act(d2_i, ActInstall) && d2_i.sae;
    tracks_d = may_track(d2_i);
  end

  // D3 kinds and clusters, loaded with the op
  logic [Clusters-1:0] main_at_q;
  logic [Clusters-1:0] sae_at_q;
  logic                same_cluster_q;
  logic                data_kind_q;
  logic                rptr_kind_q;
  logic                frees_q;
  logic                rptr_pair_q;
  logic                tracks_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      main_at_q      <= '0;
      sae_at_q       <= '0;
      same_cluster_q <= 1'b0;
      data_kind_q    <= 1'b0;
      rptr_kind_q    <= 1'b0;
      frees_q        <= 1'b0;
      rptr_pair_q    <= 1'b0;
      tracks_q       <= 1'b0;
    end else if (advance_i) begin
      main_at_q      <= main_at_d;
      sae_at_q       <= sae_at_d;
      same_cluster_q <= same_cluster_d;
      data_kind_q    <= data_kind_d;
      rptr_kind_q    <= rptr_kind_d;
      frees_q        <= frees_d;
      rptr_pair_q    <= rptr_pair_d;
      tracks_q       <= tracks_d;
    end
  end

  // Next-cycle values
  logic [Clusters-1:0] main_at_n;
  logic [Clusters-1:0] sae_at_n;
  logic [Clusters-1:0] data_read_n;
  logic [Clusters-1:0] rptr_read_n;
  logic                same_cluster_n;
  logic                data_kind_n;
  logic                rptr_kind_n;
  logic                frees_n;
  logic                rptr_pair_n;
  logic                tracks_n;
  logic                writes_done_n;  // data and main pointer writes done
  logic                sae_rptr_done_n;

  assign main_at_n       = advance_i ? main_at_d : main_at_q;
  assign sae_at_n        = advance_i ? sae_at_d : sae_at_q;
  assign data_read_n     = advance_i ? data_read_d : data_read_q;
  assign rptr_read_n     = advance_i ? rptr_read_d : rptr_read_q;
  assign same_cluster_n  = advance_i ? same_cluster_d : same_cluster_q;
  assign data_kind_n     = advance_i ? data_kind_d : data_kind_q;
  assign rptr_kind_n     = advance_i ? rptr_kind_d : rptr_kind_q;
  assign frees_n         = advance_i ? frees_d : frees_q;
  assign rptr_pair_n     = advance_i ? rptr_pair_d : rptr_pair_q;
  assign tracks_n        = advance_i ? tracks_d : tracks_q;
  assign writes_done_n   = !advance_i;
  assign sae_rptr_done_n = !advance_i && sae_rptr_done_d;

  logic hold_d;
  logic hold_q;

  assign hold_d =
      (data_kind_n && !writes_done_n && (|(data_read_n & main_at_n & data_pending_next_i))) ||
      (rptr_kind_n && !writes_done_n && (|(rptr_read_n & main_at_n & rptr_pending_next_i))) ||
      (frees_n && !sae_rptr_done_n && (|(rptr_read_n & sae_at_n & rptr_pending_next_i))) ||
      (rptr_pair_n && !writes_done_n && !sae_rptr_done_n && same_cluster_n) ||
      (track_full_next_i && tracks_n);

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= 1'b0;
    end else begin
      hold_q <= hold_d;
    end
  end

  assign hold_o = hold_q;

  // ASSERTIONS
  // verilator lint_off SYNCASYNCNET
  // The reset in disable iff looks like a synchronous use to the linter, so that warning is
  // off for the assertions only.

  // The register equals the hold formed from this cycle's state.
  logic hold_now;

  assign hold_now =
      (data_kind_q && !data_done_q && (|(data_read_q & main_at_q & data_pending_i))) ||
      (rptr_kind_q && !main_rptr_done_q && (|(rptr_read_q & main_at_q & rptr_pending_i))) ||
      (frees_q && !sae_rptr_done_q && (|(rptr_read_q & sae_at_q & rptr_pending_i))) ||
      (rptr_pair_q && !main_rptr_done_q && !sae_rptr_done_q && same_cluster_q) ||
      (track_full_i && tracks_q);

  hold_register_exact_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) hold_q == hold_now);

  // The bank registers follow the D1 and D3 ops.
  for (genvar c = 0; c < Clusters; c++) begin : g_select_check
    d1_read_select_a :
    assert property (@(posedge clk_i) disable iff (!rst_n) data_read_q[c] == (reads_data(
        d1_i
    ) && cluster_of(
        read_line(d1_i)
    ) == cluster_t'(c)) && rptr_read_q[c] == (reads_rptr(
        d1_i
    ) && cluster_of(
        read_line(d1_i)
    ) == cluster_t'(c)) && read_offset_q[c] == offset_of(
        read_line(d1_i)
    ));

    rptr_write_slot_a :
    assert property (@(posedge clk_i) disable iff (!rst_n)
        init_done_i && rptr_write_o[c] |-> main_slot_q[c] == g_write[c].main_here);

    d3_write_address_a :
    assert property (@(posedge clk_i) disable iff (!rst_n)
        write_offset_q[c] == (!init_done_i ? walk_i : d3_i.valid ? offset_of(
        d3_main_line
    ) : write_offset_q[c]));
  end
  // verilator lint_on SYNCASYNCNET

endmodule
