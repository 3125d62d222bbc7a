// Maintenance engine of one slice: walks the data lines in scope and issues one op per service slot.
module cb_maint
  import cb_pkg::*;
#(
    parameter cb_cfg_t     Cfg     = CbCfgFull,
    parameter int unsigned SliceId = 0
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    // The registers make the owner change, and only the owner map is read here.
    input  cb_maint_cmd_t                cmd_i,
    input  cb_part_cfg_t  [NumParts-1:0] part_cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    // service slot
    output logic                         svc_valid_o,
    output cb_op_t                       svc_op_o,
    input  logic                         svc_take_i,
    // writeback entries
    input  logic                         wb_free_any_i,
    input  wb_id_t                       wb_free_id_i,
    output logic                         wb_take_o,
    // free-bitmap word
    output logic          [ClusterW-1:0] walk_cluster_o,
    output logic          [         4:0] walk_word_o,
    input  logic          [        31:0] walk_free_i,
    // ops leaving D3
    // verilator lint_off UNUSEDSIGNAL
    input  cb_pipe_t                     d3_i,            // kind and decision
    // verilator lint_on UNUSEDSIGNAL
    input  logic                         d3_advance_i,
    input  logic          [ MaxMshr-1:0] mshr_valid_i,
    output logic                         busy_o
);

  // RESET
  logic rst_n;

  cb_rst_stage u_rst_stage (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  localparam int unsigned Clusters = Cfg.Clusters;
  localparam int unsigned Lines = Cfg.LinesPerCluster;
  localparam int unsigned WordBits = (Lines < 32) ? Lines : 32;
  localparam int unsigned Words = Lines / WordBits;
  localparam int unsigned BitW = $clog2(WordBits);
  localparam int unsigned InflightW = 6;
  // MSHRs allocated this soon after a REASSIGN starts may still have taken a
  // line of the cluster from a free-line candidate or victim draw made before.
  localparam int unsigned ArmCycles = 8;
  localparam int unsigned ArmW = $clog2(ArmCycles + 1);

  localparam logic [MaxClusters-1:0] BuiltClusters = MaxClusters'((65'd1 << Clusters) - 1);

  typedef logic [ClusterW-1:0] cluster_t;
  typedef logic [4:0] word_t;

  typedef enum logic [1:0] {
    MaintIdle  = 2'd0,
    MaintAddr  = 2'd1,
    MaintWalk  = 2'd2,
    MaintDrain = 2'd3
  } mode_e;

  // COMMAND
  mode_e                        mode_q;
  maint_op_e                    op_q;
  line_addr_t                   line_q;
  logic                         reassign_q;
  logic       [MaxClusters-1:0] todo_q;
  logic                         addr_send_q;
  logic       [  InflightW-1:0] inflight_q;
  logic       [    MaxMshr-1:0] pending_q;
  logic       [       ArmW-1:0] arm_q;

  logic                         start;
  logic                         own_line;
  logic       [MaxClusters-1:0] start_todo;

  assign start    = cmd_i.start && mode_q == MaintIdle;
  assign own_line = slice_of(cmd_i.line) == slice_id_t'(SliceId);

  always_comb begin
    start_todo = '0;
    if (cmd_i.op == MaintReassign) begin
      start_todo[cmd_i.cluster] = 1'b1;
    end else if (cmd_i.scope == ScopePart) begin
      start_todo = part_cfg_i[cmd_i.pid].clusters;
    end else if (cmd_i.scope == ScopeAll) begin
      start_todo = '1;
    end
    start_todo &= BuiltClusters;
  end

  // WALK
  // A word of the free bitmap is fetched while its cluster and word are in the
  // fetch registers, and its used lines are issued lowest first. cb_data
  // registers the word, so it is loaded only once the fetch registers have
  // held its address for a cycle.
  logic                    fetch_valid_q;
  logic                    fetch_ready_q;
  cluster_t                fetch_cluster_q;
  word_t                   fetch_word_q;
  logic     [WordBits-1:0] bits_q;
  cluster_t                cur_cluster_q;
  word_t                   cur_word_q;

  logic                    next_any;
  cluster_t                next_cluster;
  logic                    load;
  logic     [    BitW-1:0] low_bit;

  always_comb begin
    next_any     = 1'b0;
    next_cluster = '0;
    for (int c = MaxClusters - 1; c >= 0; c--) begin
      if (todo_q[c]) begin
        next_any     = 1'b1;
        next_cluster = cluster_t'(c);
      end
    end
    low_bit = '0;
    for (int b = WordBits - 1; b >= 0; b--) begin
      if (bits_q[b]) low_bit = BitW'(b);
    end
  end

  assign walk_cluster_o = fetch_cluster_q;
  assign walk_word_o    = fetch_word_q;
  assign load           = mode_q == MaintWalk && fetch_valid_q && fetch_ready_q && bits_q == '0;

  // SERVICE OP
  logic needs_wb;
  logic walk_ready;
  logic addr_ready;

  assign needs_wb = op_q != MaintInval;
  assign walk_ready = mode_q == MaintWalk && bits_q != '0;
  assign addr_ready = mode_q == MaintAddr && addr_send_q;
  assign svc_valid_o = (walk_ready || addr_ready) && (wb_free_any_i || !needs_wb) &&
      (inflight_q != '1);
  assign wb_take_o = svc_take_i && needs_wb;

  always_comb begin
    svc_op_o = '0;
    svc_op_o.kind = addr_ready ? OpMaintAddr : OpMaintLine;
    svc_op_o.line = addr_ready ? line_q : '0;
    svc_op_o.dline = line_idx_t'({
      cur_cluster_q, LineInClusterW'(32'(cur_word_q) * WordBits + 32'(low_bit))
    });
    svc_op_o.mop = (op_q == MaintReassign) ? MaintCleanInval : op_q;
    svc_op_o.wb_valid = needs_wb;
    svc_op_o.wb = wb_free_id_i;
  end

  // PIPELINE EXIT
  // The exit is registered before it is counted, because d3_advance_i comes
  // from the back hold and nothing here may be computed from it in its cycle.
  logic maint_exit;
  logic exit_retry;
  logic exit_line;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      maint_exit <= 1'b0;
      exit_retry <= 1'b0;
      exit_line  <= 1'b0;
    end else begin
      maint_exit <= d3_advance_i && d3_i.valid &&
          (d3_i.op.kind == OpMaintAddr || d3_i.op.kind == OpMaintLine);
      exit_retry <= d3_advance_i && d3_i.valid && d3_i.op.kind == OpMaintAddr &&
          d3_i.act == ActRetry;
      exit_line  <= d3_advance_i && d3_i.valid && d3_i.op.kind == OpMaintLine &&
          d3_i.act != ActMaint;
    end
  end

  // STATE
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      mode_q          <= MaintIdle;
      op_q            <= MaintClean;
      line_q          <= '0;
      reassign_q      <= 1'b0;
      todo_q          <= '0;
      addr_send_q     <= 1'b0;
      inflight_q      <= '0;
      pending_q       <= '0;
      arm_q           <= '0;
      fetch_valid_q   <= 1'b0;
      fetch_ready_q   <= 1'b0;
      fetch_cluster_q <= '0;
      fetch_word_q    <= '0;
      bits_q          <= '0;
      cur_cluster_q   <= '0;
      cur_word_q      <= '0;
    end else begin
      inflight_q <= inflight_q + InflightW'(svc_take_i) - InflightW'(maint_exit);
      fetch_ready_q <= fetch_valid_q && !load;

      // reassign: wait for the MSHRs that may hold a line of the cluster
      if (arm_q != '0) begin
        arm_q     <= arm_q - 1'b1;
        pending_q <= (pending_q | mshr_valid_i) & mshr_valid_i;
      end else begin
        pending_q <= pending_q & mshr_valid_i;
      end

      unique case (mode_q)
        MaintIdle: begin
          if (start) begin
            op_q       <= cmd_i.op;
            line_q     <= cmd_i.line;
            reassign_q <= cmd_i.op == MaintReassign;
            if (cmd_i.op == MaintReassign) begin
              arm_q     <= ArmW'(ArmCycles);
              pending_q <= mshr_valid_i;
            end
            if (cmd_i.op != MaintReassign && cmd_i.scope == ScopeAddr) begin
              mode_q      <= own_line ? MaintAddr : MaintIdle;
              addr_send_q <= own_line;
            end else begin
              mode_q <= MaintWalk;
              todo_q <= start_todo;
            end
          end
        end

        MaintAddr: begin
          if (svc_take_i) addr_send_q <= 1'b0;
          if (exit_retry) addr_send_q <= 1'b1;
          if (!addr_send_q && inflight_q == '0) mode_q <= MaintDrain;
        end

        MaintWalk: begin
          if (!fetch_valid_q && next_any) begin
            fetch_valid_q   <= 1'b1;
            fetch_cluster_q <= next_cluster;
            fetch_word_q    <= '0;
            todo_q[next_cluster] <= 1'b0;
          end
          if (load) begin
            bits_q        <= ~walk_free_i[WordBits-1:0];
            cur_cluster_q <= fetch_cluster_q;
            cur_word_q    <= fetch_word_q;
            if (32'(fetch_word_q) == Words - 1) fetch_valid_q <= 1'b0;
            else fetch_word_q <= fetch_word_q + 1'b1;
          end
          if (svc_take_i) bits_q[low_bit] <= 1'b0;
          if (!fetch_valid_q && !next_any && bits_q == '0) mode_q <= MaintDrain;
        end

        MaintDrain: begin
          if (inflight_q == '0 && arm_q == '0 && (!reassign_q || (pending_q & mshr_valid_i) == '0))
          begin
            mode_q     <= MaintIdle;
            reassign_q <= 1'b0;
          end
        end

        default: mode_q <= MaintIdle;
      endcase
    end
  end

  assign busy_o = mode_q != MaintIdle;

  // ASSERTIONS
  // verilator lint_off SYNCASYNCNET
  // The reset in disable iff looks like a synchronous use to the linter, so that warning is
  // off for the assertions only.
  if (Words * WordBits != Lines || Words > 32 || Clusters > MaxClusters) begin : g_size_check
    $error("cb_maint needs up to 32 bitmap words of a power-of-two line count per cluster");
  end

  take_offered_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) svc_take_i |-> svc_valid_o);

  exit_was_issued_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) maint_exit |-> inflight_q != '0);

  start_when_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) cmd_i.start |-> mode_q == MaintIdle);

  word_address_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) load |-> $stable(
      {fetch_cluster_q, fetch_word_q}
  ));

  walk_ops_never_retry_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) !exit_line);
  // verilator lint_on SYNCASYNCNET

endmodule
