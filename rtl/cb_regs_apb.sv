// APB4 completer of the register block: decode, read data and write checks.
module cb_regs_apb
  import cb_pkg::*;
#(
    parameter cb_cfg_t Cfg = CbCfgFull,
    parameter type apb_req_t = cb_apb_req_t,
    parameter type apb_rsp_t = cb_apb_rsp_t,
    parameter bit RekeyEngine = 1'b0,
    parameter bit MaintEngine = 1'b0,
    localparam int unsigned CountW = 32,
    localparam int unsigned NumPartCnt = 8,
    localparam int unsigned NumGlobalCnt = 5,
    localparam int unsigned NumIrq = 6,
    localparam int unsigned OccSumW = OccW + 2
) (
    input  logic                                                      clk_i,
    // The assertions' disable iff reads the reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                                      rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // PPROT is ignored by the register map
    /* verilator lint_off UNUSEDSIGNAL */
    input  apb_req_t                                                  apb_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output apb_rsp_t                                                  apb_rsp_o,
    input  logic                                                      ready_i,
    // accepted writes
    output logic      [    ApbDataW-1:0]                              wdata_o,
    output logic                                                      wr_ctrl_o,
    output logic                                                      wr_irq_status_o,
    output logic                                                      wr_irq_enable_o,
    output logic                                                      wr_share_o,
    output logic                                                      wr_key_next_o,
    output logic                                                      wr_rand_key_o,
    output logic      [             1:0]                              key_word_o,
    output logic                                                      wr_maint_cmd_o,
    output logic                                                      wr_maint_lo_o,
    output logic                                                      wr_maint_hi_o,
    output logic                                                      wr_err_info_o,
    output logic                                                      wr_part_cfg_o,
    output logic                                                      counter_clear_o,
    output pid_t                                                      cfg_pid_o,
    output logic      [             2:0]                              cfg_reg_o,
    output logic      [ MaxClusters-1:0]                              cluster_add_o,
    // register state
    input  logic      [        WayW-1:0]                              rsv_ways_i,
    input  logic      [      ShareW-1:0]                              rekey_share_i,
    input  logic      [    ApbDataW-1:0]                              maint_cmd_i,
    input  logic      [    ApbDataW-1:0]                              maint_addr_lo_i,
    input  logic      [    ApbDataW-1:0]                              maint_addr_hi_i,
    input  logic                                                      maint_active_i,
    input  logic                                                      rekey_busy_i,
    input  logic      [ MaxClusters-1:0]                              owned_i,
    input  logic      [ MaxClusters-1:0]                              drain_i,
    input  logic      [    NumParts-1:0][MaxClusters-1:0]             part_clusters_i,
    input  logic      [    NumParts-1:0][    WeightW-1:0]             weight_i,
    input  logic      [    NumParts-1:0][ MshrCountW-1:0]             mshr_min_i,
    input  logic      [    NumParts-1:0][ MshrCountW-1:0]             mshr_max_i,
    input  logic      [    NumParts-1:0][     TokenW-1:0]             rd_tokens_i,
    input  logic      [    NumParts-1:0][     TokenW-1:0]             wr_tokens_i,
    input  logic      [    NumParts-1:0][ NumPartCnt-1:0][CountW-1:0] part_count_i,
    input  logic      [NumGlobalCnt-1:0][     CountW-1:0]             global_count_i,
    input  logic      [    NumParts-1:0][    OccSumW-1:0]             occ_sum_i,
    input  logic      [      NumIrq-1:0]                              irq_status_i,
    input  logic      [      NumIrq-1:0]                              irq_enable_i,
    input  logic                                                      err_valid_i,
    input  logic                                                      err_overflow_i,
    input  err_kind_e                                                 err_kind_i,
    input  slice_id_t                                                 err_slice_i,
    input  logic      [    ApbDataW-1:0]                              err_where_i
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

  // FIELDS
  localparam int unsigned CtrlRekeyBit = 0;
  localparam int unsigned CtrlClearBit = 1;
  localparam int unsigned CtrlRsvLsb = 8;
  localparam int unsigned MshrMaxLsb = 16;
  localparam int unsigned WrTokensLsb = 16;
  localparam int unsigned MaintScopeLsb = 4;
  localparam int unsigned MaintClusterLsb = 16;
  localparam int unsigned ErrKindLsb = 4;
  localparam int unsigned ErrKindW = 4;
  localparam int unsigned ErrSliceLsb = 8;

  localparam int unsigned MaxTokens = 256;
  localparam int unsigned MaxShare = 16;
  localparam int unsigned MinSumW = MshrCountW + PidW;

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

  // READ DECODE
  logic [ApbAddrW-1:0] rd_addr;
  logic rd_part_cfg;
  logic rd_part_cnt;
  pid_t rd_cfg_pid;
  logic [2:0] rd_cfg_reg;
  pid_t cnt_pid;
  logic [3:0] cnt_reg;

  assign rd_addr = {apb_req_i.paddr[ApbAddrW-1:2], 2'b00};
  assign rd_part_cfg = rd_addr[ApbAddrW-1:9] == PartCfgRegion;
  assign rd_part_cnt = rd_addr[ApbAddrW-1:10] == PartCntRegion;
  assign rd_cfg_pid = rd_addr[8:5];
  assign rd_cfg_reg = rd_addr[4:2];
  assign cnt_pid = rd_addr[9:6];
  assign cnt_reg = rd_addr[5:2];

  // WRITE DECODE
  logic [ApbAddrW-1:0] write_addr_q;
  logic [ApbDataW-1:0] write_data_q;
  logic strobes_full_q;
  logic [ApbAddrW-1:0] addr;
  logic [ApbDataW-1:0] wdata;
  logic in_part_cfg;
  logic in_part_cnt;
  pid_t cfg_pid;
  logic [2:0] cfg_reg;

  assign addr = write_addr_q;
  assign wdata = write_data_q;
  assign in_part_cfg = addr[ApbAddrW-1:9] == PartCfgRegion;
  assign in_part_cnt = addr[ApbAddrW-1:10] == PartCntRegion;
  assign cfg_pid = addr[8:5];
  assign cfg_reg = addr[4:2];

  // READ DATA
  // Read data is formed in the setup phase, and again in each wait cycle, and
  // registered, so the completing access drives PRDATA straight from a flop.
  logic [ApbDataW-1:0] rdata;
  logic rd_error;
  logic [ApbDataW-1:0] rdata_q;
  logic rd_error_q;

  always_comb begin
    rdata = '0;
    rd_error = 1'b0;
    if (rd_part_cfg) begin
      unique case (rd_cfg_reg)
        CfgClustersLo: rdata = part_clusters_i[rd_cfg_pid][31:0];
        CfgClustersHi: rdata = part_clusters_i[rd_cfg_pid][63:32];
        CfgWeight: rdata = ApbDataW'(weight_i[rd_cfg_pid]);
        CfgMshr: begin
          rdata[MshrCountW-1:0] = mshr_min_i[rd_cfg_pid];
          rdata[MshrMaxLsb+:MshrCountW] = mshr_max_i[rd_cfg_pid];
        end
        CfgTokens: begin
          rdata[TokenW-1:0] = rd_tokens_i[rd_cfg_pid];
          rdata[WrTokensLsb+:TokenW] = wr_tokens_i[rd_cfg_pid];
        end
        default: rd_error = 1'b1;
      endcase
    end else if (rd_part_cnt) begin
      unique case (cnt_reg)
        CntRegHits: rdata = part_count_i[cnt_pid][PcHits];
        CntRegMisses: rdata = part_count_i[cnt_pid][PcMisses];
        CntRegOccupancy: rdata = ApbDataW'(occ_sum_i[cnt_pid]);
        CntRegWritebacks: rdata = part_count_i[cnt_pid][PcWritebacks];
        CntRegStallMshr: rdata = part_count_i[cnt_pid][PcStallMshr];
        CntRegStallHazard: rdata = part_count_i[cnt_pid][PcStallHazard];
        CntRegStallToken: rdata = part_count_i[cnt_pid][PcStallToken];
        CntRegStallRand: rdata = part_count_i[cnt_pid][PcStallRand];
        CntRegStallFull: rdata = part_count_i[cnt_pid][PcStallFull];
        default: rd_error = 1'b1;
      endcase
    end else begin
      unique case (rd_addr)
        AddrCtrl: rdata[CtrlRsvLsb+:WayW] = rsv_ways_i;
        AddrStatus: rdata[2:0] = {ready_i, maint_active_i, rekey_busy_i};
        AddrIrqStatus: rdata[NumIrq-1:0] = irq_status_i;
        AddrIrqEnable: rdata[NumIrq-1:0] = irq_enable_i;
        AddrRekeyShare: rdata[ShareW-1:0] = rekey_share_i;
        AddrHwConfig: rdata = HwConfigWord;
        AddrHwFeatures: rdata[1:0] = {MaintEngine, RekeyEngine};
        AddrKeyNext, AddrKeyNext + 12'h4, AddrKeyNext + 12'h8, AddrKeyNext + 12'hC: rdata = '0;
        AddrRandKey, AddrRandKey + 12'h4, AddrRandKey + 12'h8, AddrRandKey + 12'hC: rdata = '0;
        AddrMaintCmd: rdata = maint_cmd_i;
        AddrMaintAddrLo: rdata = maint_addr_lo_i;
        AddrMaintAddrHi: rdata = maint_addr_hi_i;
        AddrDrainLo: rdata = drain_i[31:0];
        AddrDrainHi: rdata = drain_i[63:32];
        AddrErrInfo: begin
          rdata[0] = err_valid_i;
          rdata[1] = err_overflow_i;
          rdata[ErrKindLsb+:ErrKindW] = err_kind_i;
          rdata[ErrSliceLsb+:SliceW] = err_slice_i;
        end
        AddrErrWhere: rdata = err_where_i;
        AddrSaeCount: rdata = global_count_i[GcSae];
        AddrRekeyCount: rdata = global_count_i[GcRekey];
        AddrEccCorrCount: rdata = global_count_i[GcEccCorr];
        AddrEccUncorrCount: rdata = global_count_i[GcEccUncorr];
        AddrMemErrCount: rdata = global_count_i[GcMemErr];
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
  logic [1:0] new_scope;
  logic [ClusterW-1:0] new_cluster;
  logic maint_error;
  logic ctrl_error;
  logic share_error;

  always_comb begin
    cluster_write = part_clusters_i[cfg_pid];
    cluster_keep  = '1;
    if (cfg_reg == CfgClustersLo) begin
      cluster_write[31:0] = wdata;
      cluster_keep[31:0]  = '0;
    end else begin
      cluster_write[63:32] = wdata;
      cluster_keep[63:32]  = '0;
    end
    cluster_add = cluster_write & ~part_clusters_i[cfg_pid] & ~cluster_keep;
    cluster_error = |(part_clusters_i[cfg_pid] & ~cluster_write)
        || |(cluster_add & owned_i)
        || |(cluster_add & drain_i)
        || |(cluster_add & ~BuiltClusters);
  end

  always_comb begin
    new_min = wdata[MshrCountW-1:0];
    new_max = wdata[MshrMaxLsb+:MshrCountW];
    min_sum_others = '0;
    for (int unsigned p = 0; p < NumParts; p++) begin
      if (pid_t'(p) != cfg_pid) begin
        min_sum_others += MinSumW'(mshr_min_i[p]);
      end
    end
    mshr_error = (new_max == '0)
        || (new_max > BuiltMshrs)
        || (new_min > new_max)
        || ((min_sum_others + MinSumW'(new_min)) >= MinSumW'(BuiltMshrs));
    tokens_error = (wdata[TokenW-1:0] > TokenW'(MaxTokens))
        || (wdata[WrTokensLsb+:TokenW] > TokenW'(MaxTokens));
  end

  assign new_op = maint_op_e'(wdata[1:0]);
  assign new_scope = wdata[MaintScopeLsb+:2];
  assign new_cluster = wdata[MaintClusterLsb+:ClusterW];
  assign maint_error = ((new_op != MaintReassign) && (new_scope == 2'd3))
      || ((new_op == MaintReassign) && !BuiltClusters[new_cluster]);
  // Without its engine a rekey or maintenance command is refused, so it can
  // never be accepted and then silently skipped.
  assign ctrl_error = (wdata[CtrlRekeyBit] && (rekey_busy_i || !RekeyEngine))
      || (wdata[CtrlRsvLsb+:WayW] > BuiltRsvWays);
  assign share_error = (wdata[ShareW-1:0] == '0) || (wdata[ShareW-1:0] > ShareW'(MaxShare));

  always_comb begin
    write_error = 1'b0;
    if (!strobes_full_q) begin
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
        AddrMaintCmd: write_error = maint_active_i || maint_error || !MaintEngine;
        AddrMaintAddrLo, AddrMaintAddrHi: write_error = maint_active_i;
        AddrErrInfo: write_error = 1'b0;
        default: write_error = 1'b1;
      endcase
    end
  end

  // WRITE FIELDS
  // A write is decoded and checked from its address, data and strobes as
  // registered in the setup phase, which APB holds through the access. The
  // port's input delay is then kept off the checks and the owner map.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_addr_q   <= '0;
      write_data_q   <= '0;
      strobes_full_q <= 1'b0;
    end else if (setup_phase) begin
      write_addr_q   <= rd_addr;
      write_data_q   <= apb_req_i.pwdata;
      strobes_full_q <= apb_req_i.pstrb == 4'hF;
    end
  end

  // WRITE STROBES
  assign wdata_o = wdata;
  assign wr_ctrl_o = write_fire && (addr == AddrCtrl);
  assign wr_irq_status_o = write_fire && (addr == AddrIrqStatus);
  assign wr_irq_enable_o = write_fire && (addr == AddrIrqEnable);
  assign wr_share_o = write_fire && (addr == AddrRekeyShare);
  assign wr_key_next_o = write_fire && (addr[ApbAddrW-1:4] == AddrKeyNext[ApbAddrW-1:4]);
  assign wr_rand_key_o = write_fire && (addr[ApbAddrW-1:4] == AddrRandKey[ApbAddrW-1:4]);
  assign key_word_o = addr[3:2];
  assign wr_maint_cmd_o = write_fire && (addr == AddrMaintCmd);
  assign wr_maint_lo_o = write_fire && (addr == AddrMaintAddrLo);
  assign wr_maint_hi_o = write_fire && (addr == AddrMaintAddrHi);
  assign wr_err_info_o = write_fire && (addr == AddrErrInfo) && wdata[0];
  assign wr_part_cfg_o = write_fire && in_part_cfg;
  assign counter_clear_o = wr_ctrl_o && wdata[CtrlClearBit];
  assign cfg_pid_o = cfg_pid;
  assign cfg_reg_o = cfg_reg;
  assign cluster_add_o = cluster_add;

  // OUTPUTS
  always_comb begin
    apb_rsp_o = '0;
    apb_rsp_o.prdata = access_phase ? rdata_q : '0;
    apb_rsp_o.pready = alive_q;
    apb_rsp_o.pslverr = access_phase && (apb_req_i.pwrite ? write_error : rd_error_q);
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [ApbAddrW+ApbDataW+4:0] apb_fields;
  logic apb_in_access;
  logic apb_waiting;

  // Write data and strobes need to hold only for writes
  assign apb_fields = {
    apb_req_i.paddr, apb_req_i.pwrite, apb_req_i.pwrite ? {apb_req_i.pwdata, apb_req_i.pstrb} : '0
  };
  assign apb_in_access = apb_req_i.psel && apb_req_i.penable;
  assign apb_waiting = apb_in_access && !apb_rsp_o.pready;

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
`endif

endmodule
