// APB4 register block: configuration, keys, maintenance, statistics and interrupts.
module cb_regs
  import cb_pkg::*;
#(
    parameter cb_cfg_t Cfg = CbCfgFull,
    parameter type apb_req_t = cb_apb_req_t,
    parameter type apb_rsp_t = cb_apb_rsp_t,
    // Set only in a build whose slices hold the rekey walker or maintenance engine
    parameter bit RekeyEngine = 1'b0,
    parameter bit MaintEngine = 1'b0
) (
    input logic clk_i,
    // The assertions' disable iff reads the reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // PPROT is ignored by the register map
    /* verilator lint_off UNUSEDSIGNAL */
    input  apb_req_t apb_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output apb_rsp_t apb_rsp_o,

    input logic ready_i,

    output cb_cfg_regs_t  cfg_o,
    output cb_maint_cmd_t maint_o,

    input cb_slice_evt_t    [NumSlices-1:0] evt_i,
    input cb_slice_status_t [NumSlices-1:0] status_i,

    output logic irq_o
);

  // ADDRESS MAP
  localparam logic [ApbAddrW-1:0] AddrCtrl = 12'h000;
  localparam logic [ApbAddrW-1:0] AddrStatus = 12'h004;
  localparam logic [ApbAddrW-1:0] AddrIrqStatus = 12'h008;
  localparam logic [ApbAddrW-1:0] AddrIrqEnable = 12'h00C;
  localparam logic [ApbAddrW-1:0] AddrRekeyShare = 12'h010;
  localparam logic [ApbAddrW-1:0] AddrHwConfig = 12'h014;
  localparam logic [ApbAddrW-1:0] AddrHwFeatures = 12'h01C;
  localparam logic [ApbAddrW-1:0] AddrKeyNext = 12'h020;  // four words
  localparam logic [ApbAddrW-1:0] AddrRandKey = 12'h030;  // four words
  localparam logic [ApbAddrW-1:0] AddrMaintCmd = 12'h040;
  localparam logic [ApbAddrW-1:0] AddrMaintAddrLo = 12'h044;
  localparam logic [ApbAddrW-1:0] AddrMaintAddrHi = 12'h048;
  localparam logic [ApbAddrW-1:0] AddrDrainLo = 12'h050;
  localparam logic [ApbAddrW-1:0] AddrDrainHi = 12'h054;
  localparam logic [ApbAddrW-1:0] AddrErrInfo = 12'h060;
  localparam logic [ApbAddrW-1:0] AddrErrWhere = 12'h064;
  localparam logic [ApbAddrW-1:0] AddrSaeCount = 12'h080;
  localparam logic [ApbAddrW-1:0] AddrRekeyCount = 12'h084;
  localparam logic [ApbAddrW-1:0] AddrEccCorrCount = 12'h088;
  localparam logic [ApbAddrW-1:0] AddrEccUncorrCount = 12'h08C;
  localparam logic [ApbAddrW-1:0] AddrMemErrCount = 12'h090;

  // PART_CFG[p] at 0x200 + 0x20p, PART_CNT[p] at 0x400 + 0x40p
  localparam logic [2:0] PartCfgRegion = 3'b001;
  localparam logic [1:0] PartCntRegion = 2'b01;

  localparam logic [2:0] CfgClustersLo = 3'd0;
  localparam logic [2:0] CfgClustersHi = 3'd1;
  localparam logic [2:0] CfgWeight = 3'd2;
  localparam logic [2:0] CfgMshr = 3'd3;
  localparam logic [2:0] CfgTokens = 3'd4;

  localparam logic [3:0] CntRegHits = 4'd0;
  localparam logic [3:0] CntRegMisses = 4'd1;
  localparam logic [3:0] CntRegOccupancy = 4'd2;
  localparam logic [3:0] CntRegWritebacks = 4'd3;
  localparam logic [3:0] CntRegStallMshr = 4'd4;
  localparam logic [3:0] CntRegStallHazard = 4'd5;
  localparam logic [3:0] CntRegStallToken = 4'd6;
  localparam logic [3:0] CntRegStallRand = 4'd7;
  localparam logic [3:0] CntRegStallFull = 4'd8;

  // FIELDS
  localparam int unsigned CtrlRekeyBit = 0;
  localparam int unsigned CtrlClearBit = 1;
  localparam int unsigned CtrlRsvLsb = 8;
  localparam int unsigned MshrMaxLsb = 16;
  localparam int unsigned WrTokensLsb = 16;
  localparam int unsigned MaintScopeLsb = 4;
  localparam int unsigned MaintPidLsb = 8;
  localparam int unsigned MaintClusterLsb = 16;
  localparam int unsigned MaintNewPidLsb = 24;
  localparam int unsigned MaintNewNoneBit = 28;
  localparam int unsigned ErrKindLsb = 4;
  localparam int unsigned ErrSliceLsb = 8;

  localparam int unsigned CountW = 32;
  localparam int unsigned NumIrq = 5;
  localparam int unsigned IrqSae = 0;
  localparam int unsigned IrqRekeyDone = 1;
  localparam int unsigned IrqMaintDone = 2;
  localparam int unsigned IrqUncorr = 3;
  localparam int unsigned IrqMemErr = 4;

  localparam int unsigned KeyWords = KeyW / ApbDataW;
  localparam int unsigned MaxTokens = 256;
  localparam int unsigned MaxShare = 16;
  localparam int unsigned OccSumW = OccW + 2;
  localparam int unsigned MinSumW = MshrCountW + PidW;

  // Per-partition counters, in PART_CNT order without OCCUPANCY
  localparam int unsigned NumPartCnt = 8;
  localparam int unsigned PcHits = 0;
  localparam int unsigned PcMisses = 1;
  localparam int unsigned PcWritebacks = 2;
  localparam int unsigned PcStallMshr = 3;
  localparam int unsigned PcStallHazard = 4;
  localparam int unsigned PcStallToken = 5;
  localparam int unsigned PcStallRand = 6;
  localparam int unsigned PcStallFull = 7;

  localparam int unsigned NumGlobalCnt = 5;
  localparam int unsigned GcSae = 0;
  localparam int unsigned GcRekey = 1;
  localparam int unsigned GcEccCorr = 2;
  localparam int unsigned GcEccUncorr = 3;
  localparam int unsigned GcMemErr = 4;

  localparam logic [MaxClusters-1:0] BuiltClusters =
      (Cfg.Clusters >= MaxClusters) ? '1 : MaxClusters'((65'd1 << Cfg.Clusters) - 65'd1);
  localparam logic [MshrCountW-1:0] BuiltMshrs = MshrCountW'(Cfg.NumMshr);
  localparam logic [WayW-1:0] BuiltRsvWays = WayW'(Cfg.ReserveWays);

  localparam logic [ApbDataW-1:0] HwConfigWord = {
    4'($clog2(Cfg.TagSets)),
    4'($clog2(Cfg.LinesPerCluster)),
    4'(Cfg.ReserveWays),
    4'(Cfg.BaseWays),
    8'(Cfg.NumMshr),
    8'(Cfg.Clusters)
  };

  localparam int unsigned GuardCycles = 2;
  localparam int unsigned GuardW = 2;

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

  // STATE
  logic [WayW-1:0] rsv_ways_q;
  logic [ShareW-1:0] rekey_share_q;
  logic [NumIrq-1:0] irq_status_q;
  logic [NumIrq-1:0] irq_enable_q;
  logic irq_q;

  logic [KeyWords-1:0][ApbDataW-1:0] key_next_q;
  logic [KeyWords-2:0][ApbDataW-1:0] rand_stage_q;  // words 0..2 wait for word 3
  key_t rand_key_q;
  logic rand_key_load_q;
  logic rekey_start_q;

  logic [ApbDataW-1:0] maint_cmd_q;
  logic [ApbDataW-1:0] maint_addr_lo_q;
  logic [ApbDataW-1:0] maint_addr_hi_q;
  logic maint_start_q;
  logic maint_active_q;
  logic [GuardW-1:0] maint_age_q;
  logic rekey_local_q;
  logic [GuardW-1:0] rekey_age_q;

  logic [MaxClusters-1:0] owned_q;
  pid_t [MaxClusters-1:0] owner_q;
  logic [MaxClusters-1:0] drain_q;

  logic [NumParts-1:0][WeightW-1:0] weight_q;
  logic [NumParts-1:0][MshrCountW-1:0] mshr_min_q;
  logic [NumParts-1:0][MshrCountW-1:0] mshr_max_q;
  logic [NumParts-1:0][TokenW-1:0] rd_tokens_q;
  logic [NumParts-1:0][TokenW-1:0] wr_tokens_q;

  logic err_valid_q;
  logic err_overflow_q;
  err_kind_e err_kind_q;
  slice_id_t err_slice_q;
  logic [ApbDataW-1:0] err_where_q;

  cb_slice_evt_t [NumSlices-1:0] evt_q;
  count_t [NumParts-1:0][NumPartCnt-1:0] part_count_q;
  count_t [NumGlobalCnt-1:0] global_count_q;

  logic [ApbDataW-1:0] rdata_q;
  logic rd_error_q;

  // APB PHASES
  // PREADY stays low in reset and until the cycle after every slice has
  // finished its init walk, so no transfer completes while the logic behind the
  // port is not up, and the first completed read already sees INIT_DONE.
  logic alive_q;
  logic setup_phase;
  logic access_phase;
  logic write_fire;
  logic write_error;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= ready_i;
    end
  end

  assign setup_phase  = apb_req_i.psel && !apb_req_i.penable;
  assign access_phase = apb_req_i.psel && apb_req_i.penable && alive_q;
  assign write_fire   = access_phase && apb_req_i.pwrite && !write_error;

  // ADDRESS DECODE
  logic [ApbAddrW-1:0] addr;
  logic [ApbDataW-1:0] wdata;
  logic in_part_cfg;
  logic in_part_cnt;
  pid_t cfg_pid;
  logic [2:0] cfg_reg;
  pid_t cnt_pid;
  logic [3:0] cnt_reg;
  logic [1:0] key_word;

  assign addr = {apb_req_i.paddr[ApbAddrW-1:2], 2'b00};
  assign wdata = apb_req_i.pwdata;
  assign in_part_cfg = addr[ApbAddrW-1:9] == PartCfgRegion;
  assign in_part_cnt = addr[ApbAddrW-1:10] == PartCntRegion;
  assign cfg_pid = addr[8:5];
  assign cfg_reg = addr[4:2];
  assign cnt_pid = addr[9:6];
  assign cnt_reg = addr[5:2];
  assign key_word = addr[3:2];

  // CLUSTER MAP
  logic [NumParts-1:0][MaxClusters-1:0] part_clusters;

  always_comb begin
    for (int unsigned p = 0; p < NumParts; p++) begin
      for (int unsigned c = 0; c < MaxClusters; c++) begin
        part_clusters[p][c] = owned_q[c] && (owner_q[c] == pid_t'(p));
      end
    end
  end

  // STATUS
  logic init_done;
  logic slices_rekey_busy;
  logic slices_maint_busy;
  logic rekey_busy;

  always_comb begin
    slices_rekey_busy = 1'b0;
    slices_maint_busy = 1'b0;
    for (int unsigned s = 0; s < NumSlices; s++) begin
      slices_rekey_busy |= status_i[s].rekey_busy;
      slices_maint_busy |= status_i[s].maint.busy || !status_i[s].maint.wb_idle;
    end
  end

  assign init_done  = ready_i;
  assign rekey_busy = rekey_local_q || slices_rekey_busy;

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

  // READ DATA
  // Read data is formed in the setup phase, and again in each wait cycle, and
  // registered, so the completing access drives PRDATA straight from a flop.
  logic [ApbDataW-1:0] rdata;
  logic rd_error;

  always_comb begin
    rdata = '0;
    rd_error = 1'b0;
    if (in_part_cfg) begin
      unique case (cfg_reg)
        CfgClustersLo: rdata = part_clusters[cfg_pid][31:0];
        CfgClustersHi: rdata = part_clusters[cfg_pid][63:32];
        CfgWeight: rdata = ApbDataW'(weight_q[cfg_pid]);
        CfgMshr: begin
          rdata[MshrCountW-1:0] = mshr_min_q[cfg_pid];
          rdata[MshrMaxLsb+:MshrCountW] = mshr_max_q[cfg_pid];
        end
        CfgTokens: begin
          rdata[TokenW-1:0] = rd_tokens_q[cfg_pid];
          rdata[WrTokensLsb+:TokenW] = wr_tokens_q[cfg_pid];
        end
        default: rd_error = 1'b1;
      endcase
    end else if (in_part_cnt) begin
      unique case (cnt_reg)
        CntRegHits: rdata = part_count_q[cnt_pid][PcHits];
        CntRegMisses: rdata = part_count_q[cnt_pid][PcMisses];
        CntRegOccupancy: rdata = ApbDataW'(occ_sum_q[cnt_pid]);
        CntRegWritebacks: rdata = part_count_q[cnt_pid][PcWritebacks];
        CntRegStallMshr: rdata = part_count_q[cnt_pid][PcStallMshr];
        CntRegStallHazard: rdata = part_count_q[cnt_pid][PcStallHazard];
        CntRegStallToken: rdata = part_count_q[cnt_pid][PcStallToken];
        CntRegStallRand: rdata = part_count_q[cnt_pid][PcStallRand];
        CntRegStallFull: rdata = part_count_q[cnt_pid][PcStallFull];
        default: rd_error = 1'b1;
      endcase
    end else begin
      unique case (addr)
        AddrCtrl: rdata[CtrlRsvLsb+:WayW] = rsv_ways_q;
        AddrStatus: rdata[2:0] = {init_done, maint_active_q, rekey_busy};
        AddrIrqStatus: rdata[NumIrq-1:0] = irq_status_q;
        AddrIrqEnable: rdata[NumIrq-1:0] = irq_enable_q;
        AddrRekeyShare: rdata[ShareW-1:0] = rekey_share_q;
        AddrHwConfig: rdata = HwConfigWord;
        AddrHwFeatures: rdata[1:0] = {MaintEngine, RekeyEngine};
        AddrKeyNext, AddrKeyNext + 12'h4, AddrKeyNext + 12'h8, AddrKeyNext + 12'hC: rdata = '0;
        AddrRandKey, AddrRandKey + 12'h4, AddrRandKey + 12'h8, AddrRandKey + 12'hC: rdata = '0;
        AddrMaintCmd: rdata = maint_cmd_q;
        AddrMaintAddrLo: rdata = maint_addr_lo_q;
        AddrMaintAddrHi: rdata = maint_addr_hi_q;
        AddrDrainLo: rdata = drain_q[31:0];
        AddrDrainHi: rdata = drain_q[63:32];
        AddrErrInfo: begin
          rdata[0] = err_valid_q;
          rdata[1] = err_overflow_q;
          rdata[ErrKindLsb+:3] = err_kind_q;
          rdata[ErrSliceLsb+:SliceW] = err_slice_q;
        end
        AddrErrWhere: rdata = err_where_q;
        AddrSaeCount: rdata = global_count_q[GcSae];
        AddrRekeyCount: rdata = global_count_q[GcRekey];
        AddrEccCorrCount: rdata = global_count_q[GcEccCorr];
        AddrEccUncorrCount: rdata = global_count_q[GcEccUncorr];
        AddrMemErrCount: rdata = global_count_q[GcMemErr];
        default: rd_error = 1'b1;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rdata_q <= '0;
      rd_error_q <= 1'b0;
    end else if (apb_req_i.psel && !access_phase) begin
      rdata_q <= apb_req_i.pwrite ? '0 : rdata;
      rd_error_q <= !apb_req_i.pwrite && rd_error;
    end
  end

  // WRITE CHECKS
  logic [MaxClusters-1:0] cluster_write;
  logic [MaxClusters-1:0] cluster_keep;
  logic [MaxClusters-1:0] cluster_add;
  logic cluster_error;
  logic [MshrCountW-1:0] new_min;
  logic [MshrCountW-1:0] new_max;
  logic [MinSumW-1:0] min_sum_others;
  logic mshr_error;
  logic tokens_error;
  maint_op_e new_op;
  logic maint_error;
  logic ctrl_error;
  logic share_error;

  always_comb begin
    cluster_write = part_clusters[cfg_pid];
    cluster_keep  = '1;
    if (cfg_reg == CfgClustersLo) begin
      cluster_write[31:0] = wdata;
      cluster_keep[31:0]  = '0;
    end else begin
      cluster_write[63:32] = wdata;
      cluster_keep[63:32]  = '0;
    end
    cluster_add = cluster_write & ~part_clusters[cfg_pid] & ~cluster_keep;
    cluster_error = |(part_clusters[cfg_pid] & ~cluster_write)
        || |(cluster_add & owned_q)
        || |(cluster_add & drain_q)
        || |(cluster_add & ~BuiltClusters);
  end

  always_comb begin
    new_min = wdata[MshrCountW-1:0];
    new_max = wdata[MshrMaxLsb+:MshrCountW];
    min_sum_others = '0;
    for (int unsigned p = 0; p < NumParts; p++) begin
      if (pid_t'(p) != cfg_pid) begin
        min_sum_others += MinSumW'(mshr_min_q[p]);
      end
    end
    mshr_error = (new_max == '0)
        || (new_max > BuiltMshrs)
        || (new_min > new_max)
        || ((min_sum_others + MinSumW'(new_min)) > MinSumW'(BuiltMshrs));
    tokens_error = (wdata[TokenW-1:0] > TokenW'(MaxTokens))
        || (wdata[WrTokensLsb+:TokenW] > TokenW'(MaxTokens));
  end

  logic [1:0] new_scope;
  logic [ClusterW-1:0] new_cluster;

  assign new_op = maint_op_e'(wdata[1:0]);
  assign new_scope = wdata[MaintScopeLsb+:2];
  assign new_cluster = wdata[MaintClusterLsb+:ClusterW];
  assign maint_error = ((new_op != MaintReassign) && (new_scope == 2'd3))
      || ((new_op == MaintReassign) && !BuiltClusters[new_cluster]);
  // Without its engine a rekey or maintenance command is refused, so it can
  // never be accepted and then silently skipped.
  assign ctrl_error = (wdata[CtrlRekeyBit] && (rekey_busy || !RekeyEngine))
      || (wdata[CtrlRsvLsb+:WayW] > BuiltRsvWays);
  assign share_error = (wdata[ShareW-1:0] == '0) || (wdata[ShareW-1:0] > ShareW'(MaxShare));

  always_comb begin
    write_error = 1'b0;
    if (apb_req_i.pstrb != 4'hF) begin
      write_error = 1'b1;
    end else if (in_part_cfg) begin
      unique case (cfg_reg)
        CfgClustersLo, CfgClustersHi: write_error = cluster_error;
        CfgWeight: write_error = 1'b0;
        CfgMshr: write_error = mshr_error;
        CfgTokens: write_error = tokens_error;
        default: write_error = 1'b1;
      endcase
    end else if (in_part_cnt) begin
      write_error = 1'b1;
    end else begin
      unique case (addr)
        AddrCtrl: write_error = ctrl_error;
        AddrIrqStatus, AddrIrqEnable: write_error = 1'b0;
        AddrRekeyShare: write_error = share_error;
        AddrKeyNext, AddrKeyNext + 12'h4, AddrKeyNext + 12'h8, AddrKeyNext + 12'hC:
        write_error = 1'b0;
        AddrRandKey, AddrRandKey + 12'h4, AddrRandKey + 12'h8, AddrRandKey + 12'hC:
        write_error = 1'b0;
        AddrMaintCmd: write_error = maint_active_q || maint_error || !MaintEngine;
        AddrMaintAddrLo, AddrMaintAddrHi: write_error = maint_active_q;
        AddrErrInfo: write_error = 1'b0;
        default: write_error = 1'b1;
      endcase
    end
  end

  // WRITE STROBES
  logic wr_ctrl;
  logic wr_irq_status;
  logic wr_irq_enable;
  logic wr_share;
  logic wr_key_next;
  logic wr_rand_key;
  logic wr_maint_cmd;
  logic wr_maint_lo;
  logic wr_maint_hi;
  logic wr_err_info;
  logic wr_part_cfg;
  logic rekey_go;
  logic counter_clear;

  assign wr_ctrl = write_fire && (addr == AddrCtrl);
  assign wr_irq_status = write_fire && (addr == AddrIrqStatus);
  assign wr_irq_enable = write_fire && (addr == AddrIrqEnable);
  assign wr_share = write_fire && (addr == AddrRekeyShare);
  assign wr_key_next = write_fire && (addr[ApbAddrW-1:4] == AddrKeyNext[ApbAddrW-1:4]);
  assign wr_rand_key = write_fire && (addr[ApbAddrW-1:4] == AddrRandKey[ApbAddrW-1:4]);
  assign wr_maint_cmd = write_fire && (addr == AddrMaintCmd);
  assign wr_maint_lo = write_fire && (addr == AddrMaintAddrLo);
  assign wr_maint_hi = write_fire && (addr == AddrMaintAddrHi);
  assign wr_err_info = write_fire && (addr == AddrErrInfo) && wdata[0];
  assign wr_part_cfg = write_fire && in_part_cfg;
  assign rekey_go = wr_ctrl && wdata[CtrlRekeyBit];
  assign counter_clear = wr_ctrl && wdata[CtrlClearBit];

  // CONTROL REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsv_ways_q <= BuiltRsvWays;
      rekey_share_q <= ShareW'(2);
      irq_enable_q <= '0;
    end else begin
      if (wr_ctrl) begin
        rsv_ways_q <= wdata[CtrlRsvLsb+:WayW];
      end
      if (wr_share) begin
        rekey_share_q <= wdata[ShareW-1:0];
      end
      if (wr_irq_enable) begin
        irq_enable_q <= wdata[NumIrq-1:0];
      end
    end
  end

  // KEYS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      key_next_q <= '0;
      rand_stage_q <= '0;
      rand_key_q <= '0;
      rand_key_load_q <= 1'b0;
    end else begin
      rand_key_load_q <= 1'b0;
      if (wr_key_next) begin
        key_next_q[key_word] <= wdata;
      end
      if (wr_rand_key) begin
        if (key_word == 2'(KeyWords - 1)) begin
          rand_key_q <= {wdata, rand_stage_q};
          rand_key_load_q <= 1'b1;
        end else begin
          rand_stage_q[key_word] <= wdata;
        end
      end
    end
  end

  // REKEY START
  // The slices raise rekey_busy in the cycle after the start pulse, so the
  // local flag covers those cycles before the slices' busy bits are trusted.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rekey_start_q <= 1'b0;
      rekey_local_q <= 1'b0;
      rekey_age_q   <= '0;
    end else begin
      rekey_start_q <= rekey_go;
      if (rekey_go) begin
        rekey_local_q <= 1'b1;
        rekey_age_q   <= '0;
      end else if (rekey_local_q) begin
        if (rekey_age_q != GuardW'(GuardCycles)) begin
          rekey_age_q <= rekey_age_q + GuardW'(1);
        end else if (!slices_rekey_busy) begin
          rekey_local_q <= 1'b0;
        end
      end
    end
  end

  // MAINTENANCE
  logic maint_done;
  logic maint_reassign;
  logic [ClusterW-1:0] maint_cluster;

  assign maint_reassign = maint_op_e'(maint_cmd_q[1:0]) == MaintReassign;
  assign maint_cluster = maint_cmd_q[MaintClusterLsb+:ClusterW];
  assign maint_done = maint_active_q && (maint_age_q == GuardW'(GuardCycles)) && !slices_maint_busy;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      maint_cmd_q <= '0;
      maint_addr_lo_q <= '0;
      maint_addr_hi_q <= '0;
      maint_start_q <= 1'b0;
      maint_active_q <= 1'b0;
      maint_age_q <= '0;
    end else begin
      maint_start_q <= wr_maint_cmd;
      if (wr_maint_lo) begin
        maint_addr_lo_q <= {wdata[31:LineOffW], LineOffW'(0)};
      end
      if (wr_maint_hi) begin
        maint_addr_hi_q <= {16'd0, wdata[15:0]};
      end
      if (wr_maint_cmd) begin
        maint_cmd_q <= wdata & 32'h1F3F_0F33;
        maint_active_q <= 1'b1;
        maint_age_q <= '0;
      end else if (maint_done) begin
        maint_active_q <= 1'b0;
      end else if (maint_active_q && (maint_age_q != GuardW'(GuardCycles))) begin
        maint_age_q <= maint_age_q + GuardW'(1);
      end
    end
  end

  // OWNER MAP AND DRAINING
  // A REASSIGN changes the map in the same edge that clears the draining bit
  // the slices see, so the cluster never reopens to its old owner.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owned_q <= '0;
      owner_q <= '0;
      drain_q <= '0;
    end else begin
      if (wr_maint_cmd && (new_op == MaintReassign)) begin
        drain_q[new_cluster] <= 1'b1;
      end
      if (maint_done && maint_reassign) begin
        drain_q <= '0;
        owned_q[maint_cluster] <= !maint_cmd_q[MaintNewNoneBit];
        owner_q[maint_cluster] <= maint_cmd_q[MaintNewPidLsb+:PidW];
      end
      if (wr_part_cfg && ((cfg_reg == CfgClustersLo) || (cfg_reg == CfgClustersHi))) begin
        for (int unsigned c = 0; c < MaxClusters; c++) begin
          if (cluster_add[c]) begin
            owned_q[c] <= 1'b1;
            owner_q[c] <= cfg_pid;
          end
        end
      end
    end
  end

  // PARTITION CONFIGURATION
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned p = 0; p < NumParts; p++) begin
        weight_q[p] <= WeightW'(1);
        mshr_min_q[p] <= '0;
        mshr_max_q[p] <= BuiltMshrs;
        rd_tokens_q[p] <= '0;
        wr_tokens_q[p] <= '0;
      end
    end else if (wr_part_cfg) begin
      unique case (cfg_reg)
        CfgWeight: weight_q[cfg_pid] <= wdata[WeightW-1:0];
        CfgMshr: begin
          mshr_min_q[cfg_pid] <= new_min;
          mshr_max_q[cfg_pid] <= new_max;
        end
        CfgTokens: begin
          rd_tokens_q[cfg_pid] <= wdata[TokenW-1:0];
          wr_tokens_q[cfg_pid] <= wdata[WrTokensLsb+:TokenW];
        end
        default:   ;
      endcase
    end
  end

  // SLICE EVENTS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_q <= '0;
    end else begin
      evt_q <= evt_i;
    end
  end

  logic [NumParts-1:0][NumPartCnt-1:0][NumSlices-1:0] part_events;
  logic [NumGlobalCnt-1:0][NumSlices-1:0] global_events;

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
      global_events[GcEccCorr][s] = evt_q[s].ecc_corr;
      global_events[GcEccUncorr][s] = evt_q[s].ecc_uncorr;
      global_events[GcMemErr][s] = evt_q[s].mem_err;
    end
  end

  // COUNTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_count_q   <= '0;
      global_count_q <= '0;
    end else if (counter_clear) begin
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
    end
  end

  // INTERRUPTS
  logic [NumIrq-1:0] irq_set;

  always_comb begin
    irq_set = '0;
    irq_set[IrqMaintDone] = maint_done;
    for (int unsigned s = 0; s < NumSlices; s++) begin
      irq_set[IrqSae] |= evt_q[s].sae;
      irq_set[IrqRekeyDone] |= evt_q[s].rekey_done;
      irq_set[IrqUncorr] |= evt_q[s].ecc_uncorr;
      irq_set[IrqMemErr] |= evt_q[s].mem_err;
      if (evt_q[s].err.valid) begin
        unique case (evt_q[s].err.kind)
          ErrTag, ErrRptr, ErrData, ErrPoisonWb, ErrXbar: irq_set[IrqUncorr] = 1'b1;
          ErrMemRead, ErrMemWrite: irq_set[IrqMemErr] = 1'b1;
          default: ;
        endcase
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_q <= 1'b0;
    end else begin
      irq_status_q <= (irq_status_q & ~(wr_irq_status ? wdata[NumIrq-1:0] : '0)) | irq_set;
      irq_q <= |(irq_status_q & irq_enable_q);
    end
  end

  // ERROR LOG
  logic err_any;
  logic err_many;
  slice_id_t err_first;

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
    end else if (err_any && (!err_valid_q || wr_err_info)) begin
      err_valid_q <= 1'b1;
      err_overflow_q <= err_many;
      err_kind_q <= evt_q[err_first].err.kind;
      err_slice_q <= err_first;
      err_where_q <= evt_q[err_first].err.where;
    end else if (wr_err_info) begin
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
  always_comb begin
    for (int unsigned p = 0; p < NumParts; p++) begin
      cfg_o.part[p].clusters = part_clusters[p];
      cfg_o.part[p].weight = weight_q[p];
      cfg_o.part[p].mshr_min = mshr_min_q[p];
      cfg_o.part[p].mshr_max = mshr_max_q[p];
      cfg_o.part[p].rd_tokens = rd_tokens_q[p];
      cfg_o.part[p].wr_tokens = wr_tokens_q[p];
    end
    cfg_o.rand_key = rand_key_q;
    cfg_o.rand_key_load = rand_key_load_q;
    cfg_o.key_next = key_next_q;
    cfg_o.rekey_start = rekey_start_q;
    cfg_o.rekey_share = rekey_share_q;
    cfg_o.rsv_ways = rsv_ways_q;
    cfg_o.draining = drain_q;
  end

  assign maint_o.start = maint_start_q;
  assign maint_o.op = maint_op_e'(maint_cmd_q[1:0]);
  assign maint_o.scope = maint_scope_e'(maint_cmd_q[MaintScopeLsb+:2]);
  assign maint_o.pid = maint_cmd_q[MaintPidLsb+:PidW];
  assign maint_o.line = {maint_addr_hi_q[15:0], maint_addr_lo_q[31:LineOffW]};
  assign maint_o.cluster = maint_cluster;
  assign maint_o.new_pid = maint_cmd_q[MaintNewPidLsb+:PidW];

  assign apb_rsp_o.prdata = access_phase ? rdata_q : '0;
  assign apb_rsp_o.pready = alive_q;
  assign apb_rsp_o.pslverr = access_phase && (apb_req_i.pwrite ? write_error : rd_error_q);
  assign irq_o = irq_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [ApbAddrW+ApbDataW+4:0] apb_fields;
  logic apb_in_access;
  logic apb_waiting;
  logic irq_pending;

  // Write data and strobes need to hold only for writes
  assign apb_fields = {
    apb_req_i.paddr, apb_req_i.pwrite, apb_req_i.pwrite ? {apb_req_i.pwdata, apb_req_i.pstrb} : '0
  };
  assign apb_in_access = apb_req_i.psel && apb_req_i.penable;
  assign apb_waiting = apb_in_access && !apb_rsp_o.pready;
  assign irq_pending = |(irq_status_q & irq_enable_q);

  apb_enable_needs_select :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apb_req_i.penable |-> apb_req_i.psel);

  apb_setup_then_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni) setup_phase |=> apb_in_access);

  apb_stable_in_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni) setup_phase |=> $stable(apb_fields));

  apb_hold_until_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apb_waiting |=> apb_in_access);

  apb_stable_while_waiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apb_waiting |=> $stable(apb_fields));

  apb_error_only_in_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apb_rsp_o.pslverr |-> access_phase);

  apb_no_wait_states :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alive_q |-> apb_rsp_o.pready);

  rekey_start_is_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cfg_o.rekey_start |=> !cfg_o.rekey_start);

  maint_start_only_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_maint_cmd |-> !maint_active_q);

  maint_start_needs_init :
  assert property (@(posedge clk_i) disable iff (!rst_ni) maint_o.start |-> init_done);

  drain_one_cluster :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(drain_q));

  drain_only_while_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (|drain_q) |-> maint_active_q);

  owned_clusters_built :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (owned_q & ~BuiltClusters) == '0);

  mshr_bounds_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mshr_min_sum_all() <= MinSumW'(BuiltMshrs));

  irq_follows_status :
  assert property (@(posedge clk_i) disable iff (!rst_ni) irq_pending |=> irq_o);

  irq_low_without_cause :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !irq_pending |=> !irq_o);

  function automatic logic [MinSumW-1:0] mshr_min_sum_all();
    logic [MinSumW-1:0] total;
    total = '0;
    for (int unsigned p = 0; p < NumParts; p++) begin
      total += MinSumW'(mshr_min_q[p]);
      if (mshr_min_q[p] > mshr_max_q[p]) total = '1;
    end
    return total;
  endfunction
`endif

endmodule
