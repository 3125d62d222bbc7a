// Tag invalidations requested at D3, the victim tracker's input and the declared-line check.
module cb_data_inval
  import cb_pkg::*;
  import cb_data_pkg::*;
#(
    parameter int unsigned Watchers = 5
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            advance_i,
    // Only the lines, locations and decode fields of the ops are used.
    // verilator lint_off UNUSEDSIGNAL
    input  cb_pipe_t                        k_i,
    input  cb_pipe_t                        d1_i,
    input  cb_pipe_t                        d2_i,
    input  cb_pipe_t                        d3_i,
    input  d3_flags_t                       d3_flags_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                            hit_rptr_ok_i,
    input  logic                            hit_drops_i,
    input  logic                            victim_live_i,
    input  logic                            sae_rptr_ok_i,
    input  logic                            maint_found_i,
    input  cb_rptr_t                        rptr_i,            // D3 pointer
    input  logic                            rptr_bad_i,
    input  logic         [WordsPerLine-1:0] bad_i,
    input  line_t                           data_i,
    input  pid_t         [ MaxClusters-1:0] owner_i,
    input  line_idx_t                       k_hit_line_i,
    output logic                            decl_hit_o,
    output cb_tinv_req_t                    tinv_req_o,
    // victim tracker
    output logic                            push_o,
    output logic                            push_need_rsp_o,
    output logic                            push_victim_o,
    output victim_kind_e                    push_kind_o,
    output mshr_id_t                        push_mshr_o,
    output wb_id_t                          push_wb_o,
    output logic                            push_dirty_o,
    output logic                            push_uncorr_o,
    output pid_t                            push_pid_o,
    output line_addr_t                      push_addr_o,
    output cb_tag_loc_t                     push_loc_o,
    output line_t                           push_data_o,
    output logic                            push_decl_o,
    output line_idx_t                       push_decl_line_o,
    output logic         [    Watchers-1:0] sae_valid_o,
    output cb_tag_loc_t  [    Watchers-1:0] sae_loc_o,
    output line_idx_t    [    Watchers-1:0] sae_dline_o,
    output line_addr_t   [    Watchers-1:0] sae_addr_o,
    output line_idx_t    [             1:0] decl_query_o,
    input  logic         [             1:0] decl_hit_i,
    output logic                            sae_mismatch_o
);

  // RESET
  logic rst_n;

  cb_rst_stage u_rst_stage (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  logic hit_error;
  logic sae_declared;

  assign hit_error = d3_flags_i.hit_op && !hit_rptr_ok_i;

  // REQUEST AND TRACKER ENTRY
  cb_tinv_req_t request;

  always_comb begin
    request         = '0;
    push_need_rsp_o = 1'b0;
    push_victim_o   = 1'b0;
    push_decl_o     = 1'b0;
    push_kind_o     = VictimMiss;
    push_dirty_o    = 1'b0;
    push_uncorr_o   = 1'b0;
    if (hit_error) begin
      // A relocation has already moved the tag, so its new entry is the one cleared
      request = '{
          valid: 1'b1,
          loc: d3_flags_i.reloc ? d3_i.ins_loc : d3_i.hit_loc,
          line: d3_i.hit_line,
          force_inv: 1'b1,
          check_addr: 1'b0,
          addr: '0,
          keep: 1'b0
      };
      push_need_rsp_o = 1'b1;
      push_decl_o = hit_drops_i;
    end else if (d3_flags_i.evicts) begin
      push_need_rsp_o = victim_live_i;
      push_victim_o   = 1'b1;
      push_decl_o     = 1'b1;
      push_dirty_o    = victim_live_i && rptr_i.dirty;
      push_uncorr_o   = rptr_bad_i || (victim_live_i && (|bad_i));
      if (victim_live_i) begin
        request = '{
            valid: 1'b1,
            loc: rptr_i.loc,
            line: d3_i.aline,
            force_inv: 1'b0,
            check_addr: 1'b0,
            addr: '0,
            keep: 1'b0
        };
      end
    end else if (d3_flags_i.maint) begin
      // A CLEAN only reads the tag, for the address of its writeback
      if (maint_found_i) begin
        request = '{
            valid: 1'b1,
            loc: rptr_i.loc,
            line: main_line(d3_i),
            force_inv: 1'b0,
            check_addr: d3_i.op.kind == OpMaintAddr,
            addr: d3_i.op.line,
            keep: d3_i.op.mop == MaintClean
        };
      end
      push_need_rsp_o = maint_found_i;
      push_victim_o   = d3_i.op.wb_valid;
      push_decl_o     = 1'b1;
      push_kind_o     = VictimMaint;
      push_dirty_o    = maint_found_i && rptr_i.dirty && d3_i.op.mop != MaintInval;
      push_uncorr_o   = maint_found_i && (|bad_i);
    end else begin
      if (d3_flags_i.drops_tag) begin
        // Matched by address as well: a younger SAE install may already
        // have put its own tag at this location, even for the same line.
        request = '{
            valid: 1'b1,
            loc: d3_i.ins_loc,
            line: d3_i.op.dline,
            force_inv: 1'b0,
            check_addr: 1'b1,
            addr: d3_i.op.line,
            keep: 1'b0
        };
        push_need_rsp_o = 1'b1;
        push_decl_o = 1'b1;
      end
      if (d3_flags_i.frees) begin
        push_victim_o = 1'b1;
        push_decl_o   = 1'b1;
        push_kind_o   = VictimSae;
        push_dirty_o  = sae_rptr_ok_i && rptr_i.dirty;
        push_uncorr_o = rptr_bad_i || sae_mismatch_o || (sae_rptr_ok_i && (|bad_i));
      end
    end
  end

  assign push_o = advance_i && (hit_error || d3_flags_i.evicts || d3_flags_i.frees ||
                                d3_flags_i.drops_tag || d3_flags_i.maint);
  assign push_mshr_o = d3_i.kmshr;
  assign push_wb_o = d3_i.op.wb;
  assign push_pid_o = owner_i[cluster_of(read_line(d3_i))];
  assign push_addr_o = d3_flags_i.maint ? d3_i.op.line : d3_i.sae_line;
  assign push_loc_o = rptr_i.loc;
  assign push_data_o = push_dirty_o ? data_i : '0;
  assign push_decl_line_o = d3_flags_i.drops_tag ? d3_i.op.dline : read_line(d3_i);

  // The request leaves from a register in the cycle after its op left D3, so
  // that the tag stage's bank select never waits for the hold. The tracker
  // entry is pushed in the same edge and waits for the answer as before.
  cb_tinv_req_t request_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      request_q <= '0;
    end else begin
      request_q       <= request;
      request_q.valid <= request.valid && advance_i;
    end
  end

  assign tinv_req_o = request_q;

  // SAE WATCHERS
  // An SAE install that takes over a victim's tag is looked for from K to one
  // stage past D3, because the invalidation now reads the tag a cycle after
  // the victim left D3.
  logic        d4_frees_q;
  cb_tag_loc_t d4_sae_loc_q;
  line_idx_t   d4_sae_dline_q;
  line_addr_t  d4_sae_line_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      d4_frees_q     <= 1'b0;
      d4_sae_loc_q   <= '0;
      d4_sae_dline_q <= '0;
      d4_sae_line_q  <= '0;
    end else if (advance_i) begin
      d4_frees_q     <= d3_flags_i.frees;
      d4_sae_loc_q   <= d3_i.sae_loc;
      d4_sae_dline_q <= d3_i.sae_dline;
      d4_sae_line_q  <= d3_i.sae_line;
    end
  end

  assign sae_valid_o = {
    d4_frees_q, d3_flags_i.frees, frees_sae(d2_i), frees_sae(d1_i), frees_sae(k_i)
  };
  assign sae_loc_o = {d4_sae_loc_q, d3_i.sae_loc, d2_i.sae_loc, d1_i.sae_loc, k_i.sae_loc};
  assign sae_dline_o = {
    d4_sae_dline_q, d3_i.sae_dline, d2_i.sae_dline, d1_i.sae_dline, k_i.sae_dline
  };
  assign sae_addr_o = {d4_sae_line_q, d3_i.sae_line, d2_i.sae_line, d1_i.sae_line, k_i.sae_line};

  // DECLARED LINES
  logic [3:0] stage_declares;

  assign stage_declares = {
    declares(d3_i, k_hit_line_i),
    declares(d2_i, k_hit_line_i),
    declares(d1_i, k_hit_line_i),
    declares(k_i, k_hit_line_i)
  };
  assign decl_query_o = {d3_i.sae_dline, k_hit_line_i};
  assign decl_hit_o = (|stage_declares) || decl_hit_i[0];
  assign sae_declared = decl_hit_i[1];

  // An SAE victim whose reverse pointer names another tag is an error,
  // unless an older op has declared the line: the victim tag was then an
  // install's tag that a drop is taking back, or a miss is evicting the line.
  assign sae_mismatch_o = rptr_i.valid && !sae_rptr_ok_i && !sae_declared;

  // ASSERTIONS
  // verilator lint_off SYNCASYNCNET
  // The reset in disable iff looks like a synchronous use to the linter, so that warning is
  // off for the assertions only.
  if (Watchers != 5) begin : g_watcher_check
    $error("cb_data_inval watches K, D1, D2, D3 and the stage after D3");
  end

  // A hit whose reverse pointer does not name its tag has its tag cleared.
  hit_tag_cleared_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      advance_i && hit_error |=> tinv_req_o.valid && tinv_req_o.force_inv);
  // verilator lint_on SYNCASYNCNET

endmodule
