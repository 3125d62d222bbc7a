// Event counters, occupancy sums, interrupts and error log of the register block.
module cb_regs_stat
  import cb_pkg::*;
#(
    localparam int unsigned CountW = 32,
    localparam int unsigned NumPartCnt = 8,  // PART_CNT order without OCCUPANCY
    localparam int unsigned NumGlobalCnt = 5,
    localparam int unsigned NumIrq = 6,
    localparam int unsigned OccSumW = OccW + 2
) (
    input  logic                                                            clk_i,
    input  logic                                                            rst_ni,
    input  cb_slice_evt_t    [   NumSlices-1:0]                             evt_i,
    input  cb_slice_status_t [   NumSlices-1:0]                             status_i,
    // register writes
    input  logic                                                            counter_clear_i,
    input  logic                                                            irq_status_write_i,
    input  logic                                                            irq_enable_write_i,
    input  logic                                                            err_clear_i,
    // Only the interrupt bits of the written word are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic             [    ApbDataW-1:0]                             wdata_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                                            maint_done_i,
    // read back
    output logic             [    NumParts-1:0][NumPartCnt-1:0][CountW-1:0] part_count_o,
    output logic             [NumGlobalCnt-1:0][    CountW-1:0]             global_count_o,
    output logic             [    NumParts-1:0][   OccSumW-1:0]             occ_sum_o,
    output logic             [      NumIrq-1:0]                             irq_status_o,
    output logic             [      NumIrq-1:0]                             irq_enable_o,
    output logic                                                            err_valid_o,
    output logic                                                            err_overflow_o,
    output err_kind_e                                                       err_kind_o,
    output slice_id_t                                                       err_slice_o,
    output logic             [    ApbDataW-1:0]                             err_where_o,
    output logic                                                            irq_o
);

  localparam int unsigned PcHits = 0;
  localparam int unsigned PcMisses = 1;
  localparam int unsigned PcWritebacks = 2;
  localparam int unsigned PcStallMshr = 3;
  localparam int unsigned PcStallHazard = 4;
  localparam int unsigned PcStallToken = 5;
  localparam int unsigned PcStallRand = 6;
  localparam int unsigned PcStallFull = 7;

  localparam int unsigned GcSae = 0;
  localparam int unsigned GcRekey = 1;
  localparam int unsigned GcEccCorr = 2;
  localparam int unsigned GcEccUncorr = 3;
  localparam int unsigned GcMemErr = 4;

  localparam int unsigned IrqSae = 0;
  localparam int unsigned IrqRekeyDone = 1;
  localparam int unsigned IrqMaintDone = 2;
  localparam int unsigned IrqUncorr = 3;
  localparam int unsigned IrqMemErr = 4;
  localparam int unsigned IrqLost = 5;

  typedef logic [CountW-1:0] count_t;
  typedef logic [2:0] inc_t;  // 0 .. 4 events per cycle

  function automatic inc_t count_bits(logic [NumSlices-1:0] bits);
    inc_t total;
    total = '0;
    for (int unsigned s = 0; s < NumSlices; s++) begin
      total += inc_t'(bits[s]);
    end
    return total;
  endfunction

  // OCCUPANCY SUMS
  // The sum over the slices is registered per partition, so a read only
  // selects, and it returns the occupancy of the previous cycle.
  logic [NumParts-1:0][OccSumW-1:0] occ_sum;
  logic [NumParts-1:0][OccSumW-1:0] occ_sum_q;

  always_comb begin
    occ_sum = '0;
    for (int unsigned p = 0; p < NumParts; p++) begin
      for (int unsigned s = 0; s < NumSlices; s++) begin
        occ_sum[p] += OccSumW'(status_i[s].occ[p]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      occ_sum_q <= '0;
    end else begin
      occ_sum_q <= occ_sum;
    end
  end

  // SLICE EVENTS
  cb_slice_evt_t [NumSlices-1:0] evt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_q <= '0;
    end else begin
      evt_q <= evt_i;
    end
  end

  logic [NumParts-1:0][NumPartCnt-1:0][NumSlices-1:0] part_events;
  logic [NumGlobalCnt-1:0][NumSlices-1:0] global_events;
  logic [NumSlices-1:0] mem_write_errs;  // read errors are in global_events
  logic [4:0] corr_more;  // 0 .. 16 corrections beyond the tag's

  always_comb begin
    for (int unsigned s = 0; s < NumSlices; s++) begin
      for (int unsigned p = 0; p < NumParts; p++) begin
        part_events[p][PcHits][s] = evt_q[s].hit && (evt_q[s].hit_pid == pid_t'(p));
        part_events[p][PcMisses][s] = evt_q[s].miss && (evt_q[s].miss_pid == pid_t'(p));
        part_events[p][PcWritebacks][s] = evt_q[s].wback && (evt_q[s].wback_pid == pid_t'(p));
        part_events[p][PcStallMshr][s] = evt_q[s].stall_quota[p];
        part_events[p][PcStallHazard][s] = evt_q[s].stall_hazard[p];
        part_events[p][PcStallToken][s] = evt_q[s].stall_token[p];
        part_events[p][PcStallRand][s] = evt_q[s].stall_rand[p];
        part_events[p][PcStallFull][s] = evt_q[s].stall_full[p];
      end
      global_events[GcSae][s] = evt_q[s].sae;
      global_events[GcRekey][s] = evt_q[s].rekey_done;
      global_events[GcEccCorr][s] = evt_q[s].ecc_corr[0];
      global_events[GcEccUncorr][s] = evt_q[s].ecc_uncorr;
      global_events[GcMemErr][s] = evt_q[s].mem_err[0];
      mem_write_errs[s] = evt_q[s].mem_err[1];
    end
  end

  // Units of one slice can correct words of different ops in one cycle
  always_comb begin
    corr_more = '0;
    for (int unsigned s = 0; s < NumSlices; s++) begin
      for (int unsigned unit = 1; unit < 5; unit++) begin
        corr_more += 5'(evt_q[s].ecc_corr[unit]);
      end
    end
  end

  // COUNTERS
  count_t [NumParts-1:0][NumPartCnt-1:0] part_count_q;
  count_t [NumGlobalCnt-1:0] global_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_count_q   <= '0;
      global_count_q <= '0;
    end else if (counter_clear_i) begin
      part_count_q   <= '0;
      global_count_q <= '0;
    end else begin
      for (int unsigned p = 0; p < NumParts; p++) begin
        for (int unsigned k = 0; k < NumPartCnt; k++) begin
          part_count_q[p][k] <= part_count_q[p][k] + CountW'(count_bits(part_events[p][k]));
        end
      end
      for (int unsigned g = 0; g < NumGlobalCnt; g++) begin
        global_count_q[g] <= global_count_q[g] + CountW'(count_bits(global_events[g]));
      end
      global_count_q[GcEccCorr] <= global_count_q[GcEccCorr] +
          CountW'(count_bits(global_events[GcEccCorr])) + CountW'(corr_more);
      // A slice can return a read and a write error in one cycle
      global_count_q[GcMemErr] <= global_count_q[GcMemErr] +
          CountW'(count_bits(global_events[GcMemErr])) + CountW'(count_bits(mem_write_errs));
    end
  end

  // INTERRUPTS
  logic [NumIrq-1:0] irq_set;
  logic [NumIrq-1:0] irq_status_q;
  logic [NumIrq-1:0] irq_enable_q;
  logic              irq_q;

  always_comb begin
    irq_set = '0;
    irq_set[IrqMaintDone] = maint_done_i;
    for (int unsigned s = 0; s < NumSlices; s++) begin
      irq_set[IrqSae] |= evt_q[s].sae;
      irq_set[IrqRekeyDone] |= evt_q[s].rekey_done;
      irq_set[IrqUncorr] |= evt_q[s].ecc_uncorr;
      irq_set[IrqMemErr] |= |evt_q[s].mem_err;
      if (evt_q[s].err.valid) begin
        unique case (evt_q[s].err.kind)
          ErrTag, ErrRptr, ErrData, ErrPoisonWb, ErrXbar: irq_set[IrqUncorr] = 1'b1;
          ErrMemRead, ErrMemWrite: irq_set[IrqMemErr] = 1'b1;
          ErrLost: irq_set[IrqLost] = 1'b1;
          default: ;
        endcase
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      irq_status_q <= (irq_status_q & ~(irq_status_write_i ? wdata_i[NumIrq-1:0] : '0)) | irq_set;
      if (irq_enable_write_i) begin
        irq_enable_q <= wdata_i[NumIrq-1:0];
      end
      irq_q <= |(irq_status_q & irq_enable_q);
    end
  end

  // ERROR LOG
  logic                     err_any;
  logic                     err_many;
  slice_id_t                err_first;
  logic                     err_valid_q;
  logic                     err_overflow_q;
  err_kind_e                err_kind_q;
  slice_id_t                err_slice_q;
  logic      [ApbDataW-1:0] err_where_q;

  always_comb begin
    err_any   = 1'b0;
    err_many  = 1'b0;
    err_first = '0;
    for (int s = NumSlices - 1; s >= 0; s--) begin
      if (evt_q[s].err.valid) begin
        err_many  = err_many || err_any;
        err_any   = 1'b1;
        err_first = slice_id_t'(s);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
      err_overflow_q <= 1'b0;
      err_kind_q <= ErrNone;
      err_slice_q <= '0;
      err_where_q <= '0;
    end else if (err_any && (!err_valid_q || err_clear_i)) begin
      err_valid_q <= 1'b1;
      err_overflow_q <= err_many;
      err_kind_q <= evt_q[err_first].err.kind;
      err_slice_q <= err_first;
      err_where_q <= evt_q[err_first].err.where;
    end else if (err_clear_i) begin
      err_valid_q <= 1'b0;
      err_overflow_q <= 1'b0;
      err_kind_q <= ErrNone;
      err_slice_q <= '0;
      err_where_q <= '0;
    end else if (err_any) begin
      err_overflow_q <= 1'b1;
    end
  end

  // OUTPUTS
  assign part_count_o   = part_count_q;
  assign global_count_o = global_count_q;
  assign occ_sum_o      = occ_sum_q;
  assign irq_status_o   = irq_status_q;
  assign irq_enable_o   = irq_enable_q;
  assign err_valid_o    = err_valid_q;
  assign err_overflow_o = err_overflow_q;
  assign err_kind_o     = err_kind_q;
  assign err_slice_o    = err_slice_q;
  assign err_where_o    = err_where_q;
  assign irq_o          = irq_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic irq_pending;

  assign irq_pending = |(irq_status_q & irq_enable_q);

  irq_follows_status :
  assert property (@(posedge clk_i) disable iff (!rst_ni) irq_pending |=> irq_o);

  irq_low_without_cause :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !irq_pending |=> !irq_o);
`endif

endmodule
