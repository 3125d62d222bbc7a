// D3 answers, occupancy events and error reports of the data stages.
module cb_data_resp
  import cb_pkg::*;
  import cb_data_pkg::*;
(
    input  logic                             advance_i,
    // Only the requester, lines and decode fields of the op are used.
    // verilator lint_off UNUSEDSIGNAL
    input  cb_pipe_t                         d3_i,
    input  d3_flags_t                        d3_flags_i,
    // verilator lint_on UNUSEDSIGNAL
    input  line_t                            data_i,
    input  logic          [WordsPerLine-1:0] bad_i,
    input  logic                             data_corr_i,
    input  logic                             rptr_bad_i,
    input  logic                             rptr_corr_i,
    input  logic                             hit_rptr_ok_i,
    input  logic                             hit_drops_i,
    input  logic                             victim_live_i,
    input  logic                             sae_rptr_ok_i,
    input  logic                             sae_mismatch_i,
    input  logic                             maint_frees_i,
    input  logic                             write_lost_i,
    input  logic          [WordsPerLine-1:0] merge_bad_i,
    input  pid_t          [ MaxClusters-1:0] owner_i,
    input  cb_err_evt_t                      track_err_i,
    input  logic                             track_uncorr_i,
    output logic                             rd_valid_o,
    output cb_slc_rdrsp_t                    rd_o,
    output logic                             wr_valid_o,
    output cb_slc_wrack_t                    wr_o,
    output logic                             rd_pending_o,
    output logic                             wr_pending_o,
    output cb_occ_evt_t                      occ_o,
    output logic                             ecc_corr_o,
    output logic                             ecc_uncorr_o,
    output cb_err_evt_t                      err_o
);

  logic hit_error;

  assign hit_error = d3_flags_i.hit_op && !hit_rptr_ok_i;

  // ANSWERS
  logic read_bad;
  logic write_bad;
  logic tag_err_read;
  logic tag_err_write;

  assign read_bad      = !hit_rptr_ok_i || (|bad_i);
  assign write_bad     = !hit_rptr_ok_i || (|merge_bad_i) || write_lost_i;
  assign tag_err_read  = d3_flags_i.tag_err && d3_i.op.kind == OpRead;
  assign tag_err_write = d3_flags_i.tag_err && d3_i.op.kind != OpRead;
  assign rd_pending_o  = d3_flags_i.read_hit || tag_err_read;
  assign wr_pending_o  = d3_flags_i.write_hit || tag_err_write;

  // A refused read carries zeros, not the data register of an older op
  always_comb begin
    rd_valid_o = advance_i && rd_pending_o;
    rd_o = '{
        port: d3_i.op.port,
        tag: d3_i.op.tag,
        resp: (read_bad || tag_err_read) ? RespSlvErr : RespOkay,
        data: tag_err_read ? '0 : data_i
    };
    wr_valid_o = advance_i && wr_pending_o;
    wr_o = '{
        port: d3_i.op.port,
        tag: d3_i.op.tag,
        resp: (write_bad || tag_err_write) ? RespSlvErr : RespOkay
    };
  end

  // OCCUPANCY
  always_comb begin
    occ_o = '0;
    occ_o.inc = advance_i && d3_flags_i.install;
    occ_o.inc_pid = owner_i[cluster_of(d3_i.op.dline)];
    occ_o.dec = advance_i && ((d3_flags_i.evicts && victim_live_i) || maint_frees_i || hit_drops_i);
    occ_o.dec_pid = owner_i[cluster_of(main_line(d3_i))];
    occ_o.dec2 = advance_i && d3_flags_i.frees && sae_rptr_ok_i;
    occ_o.dec2_pid = owner_i[cluster_of(d3_i.sae_dline)];
  end

  // ERRORS
  cb_err_evt_t d3_err;

  always_comb begin
    d3_err     = '0;
    ecc_corr_o = 1'b0;
    if (advance_i && d3_i.valid) begin
      ecc_corr_o = data_corr_i || rptr_corr_i;
      if (hit_error || (d3_flags_i.evicts && rptr_bad_i) ||
          (d3_flags_i.frees && (rptr_bad_i || sae_mismatch_i))) begin
        d3_err = '{valid: 1'b1, kind: ErrRptr, where: 32'(read_line(d3_i))};
      end else if ((d3_flags_i.read_hit && (|bad_i)) ||
                   (d3_flags_i.write_hit && (|merge_bad_i))) begin
        d3_err = '{valid: 1'b1, kind: ErrData, where: 32'(read_line(d3_i))};
      end
    end
  end

  // One log entry per cycle, D3 first; the tracker's event is still counted.
  assign err_o        = d3_err.valid ? d3_err : track_err_i;
  assign ecc_uncorr_o = d3_err.valid || track_uncorr_i;

  // ASSERTIONS
  always_comb begin
    assert final (!(advance_i && hit_error) || (d3_err.valid && d3_err.kind == ErrRptr));
  end

endmodule
