// Two slices from one warm start, fed the same requests of one partition and free traffic of the others.
module noninterference
  import cb_pkg::*;
#(
    parameter int unsigned Requests = 4,
    parameter int unsigned Clusters = 2,
    parameter int unsigned Reads = 4,
    parameter int unsigned Reach = 0,  // see reach_goals
    parameter logic [4:0] GoalSet = 5'b11111  // goals kept, bit n for goal n + 1
) (
    input logic                                clk_i,
    input logic                                rst_ni,
    // both copies, held from the first cycle
    input pid_t                                part_i,
    input cb_cfg_regs_t                        settings_i,
    input line_t                               image_i,
    input logic  [Requests*(2+LineAddrW+StrbW+DataW)-1:0] request_i,
    input logic                                rand_key_load_i,  // both copies
    input logic  [     1:0]                    part_valid_i,
    input logic  [     1:0][NumPorts-1:1]      other_valid_i,
    input cb_lreq_t [1:0][NumPorts-1:1]        other_i,
    input line_t [     1:0][NumPorts-1:1]      other_data_i,
    input logic  [     1:0]                    rd_ready_i,
    input logic  [     1:0]                    wr_ready_i,
    // memory timing of each copy
    input logic  [     1:0]                    ar_accept_i,
    input logic  [     1:0]                    aw_accept_i,
    input logic  [     1:0]                    w_accept_i,
    input logic  [     1:0]                    r_answer_i,
    input logic  [     1:0][$clog2(Reads)-1:0] r_pick_i,
    input logic  [     1:0]                    b_answer_i,
    input logic  [     1:0][NumStreams-1:0]    refill_i  // random streams of each copy
);

  localparam cb_cfg_t Cfg = proof_pkg::slice_cfg(Clusters);
  localparam int unsigned Copies = 2;
  localparam int unsigned IndexW = $clog2(Requests + 1);
  localparam int unsigned PartPort = 0;
  localparam int unsigned LineBits = 6;  // low line-address bits that may differ
  localparam int unsigned DataBits = 4;  // low data bits of other partitions' writes

  typedef struct packed {
    logic       write;
    logic       stash;
    line_addr_t line;
    strb_t      mask;
    line_t      data;
  } request_t;

  // SHARED SETTINGS
  // Held from the first cycle and equal in both copies.
  pid_t                        part;
  cb_cfg_regs_t                settings;
  line_t                       image;
  request_t     [Requests-1:0] request;

  assign part     = part_i;
  assign settings = settings_i;
  assign image    = image_i;
  assign request  = request_i;

  held_value #(.T(pid_t)) u_part_held (
      .clk_i  (clk_i),
      .value_i(part_i)
  );

  held_value #(.T(cb_cfg_regs_t)) u_settings_held (
      .clk_i  (clk_i),
      .value_i(settings_i)
  );

  held_value #(.T(line_t)) u_image_held (
      .clk_i  (clk_i),
      .value_i(image_i)
  );

  held_value #(.T(logic [Requests*$bits(request_t)-1:0])) u_request_held (
      .clk_i  (clk_i),
      .value_i(request_i)
  );

  cb_cfg_regs_t cfg_regs;

  always_comb begin
    cfg_regs = settings;
    cfg_regs.rand_key_load = rand_key_load_i;
    cfg_regs.rekey_start = 1'b0;
    cfg_regs.draining = '0;
  end

  // RESET
  logic unit_rst_n;

  unit_reset u_reset (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .unit_rst_no(unit_rst_n)
  );

  // COPIES
  logic          [Copies-1:0][NumPorts-1:0] lreq_valid;
  cb_lreq_t      [Copies-1:0][NumPorts-1:0] lreq;
  line_t         [Copies-1:0][NumPorts-1:0] lreq_data;
  logic          [Copies-1:0][NumPorts-1:0] lreq_ready;
  logic          [Copies-1:0]               rsp_rd_valid;
  cb_slc_rdrsp_t [Copies-1:0]               rsp_rd;
  logic          [Copies-1:0]               rsp_wr_valid;
  cb_slc_wrack_t [Copies-1:0]               rsp_wr;
  cb_commit_t    [Copies-1:0]               commit;
  cb_slice_evt_t [Copies-1:0]               evt;
  logic          [Copies-1:0]               memory_full;

  for (genvar copy = 0; copy < Copies; copy++) begin : g_copy
    // verilator lint_off UNUSEDSIGNAL
    cb_slice_status_t status;
    // verilator lint_on UNUSEDSIGNAL

    slice_copy #(
        .Cfg  (Cfg),
        .Reads(Reads)
    ) u_copy (
        .clk_i         (clk_i),
        .rst_ni        (unit_rst_n),
        .lreq_valid_i  (lreq_valid[copy]),
        .lreq_i        (lreq[copy]),
        .lreq_data_i   (lreq_data[copy]),
        .lreq_ready_o  (lreq_ready[copy]),
        .cfg_i         (cfg_regs),
        .rsp_rd_valid_o(rsp_rd_valid[copy]),
        .rsp_rd_o      (rsp_rd[copy]),
        .rsp_rd_ready_i(rd_ready_i[copy]),
        .rsp_wr_valid_o(rsp_wr_valid[copy]),
        .rsp_wr_o      (rsp_wr[copy]),
        .rsp_wr_ready_i(wr_ready_i[copy]),
        .commit_o      (commit[copy]),
        .evt_o         (evt[copy]),
        .maint_i       ('0),
        .status_o      (status),
        .refill_i      (refill_i[copy]),
          .image_i       (image),
        .ar_accept_i   (ar_accept_i[copy]),
        .aw_accept_i   (aw_accept_i[copy]),
        .w_accept_i    (w_accept_i[copy]),
        .r_answer_i    (r_answer_i[copy]),
        .r_pick_i      (r_pick_i[copy]),
        .b_answer_i    (b_answer_i[copy]),
        .memory_full_o (memory_full[copy])
    );
  end

  // REQUESTS OF THE WATCHED PARTITION
  // Each copy sends the same list in order on port 0, at its own pace. The
  // request index is the tag, so every answer names its request.
  logic [Copies-1:0][IndexW-1:0] sent_q;
  logic [Copies-1:0] part_send;

  for (genvar copy = 0; copy < Copies; copy++) begin : g_send
    request_t next;

    assign next = request[sent_q[copy][$clog2(Requests)-1:0]];
    assign part_send[copy] = lreq_valid[copy][PartPort] && lreq_ready[copy][PartPort];

    // A request waits until every earlier request of the other channel to its
    // line is answered. A read and a write in flight together may or may not
    // see each other, and memory timing, which each copy has on its own,
    // decides.
    logic next_waits;

    always_comb begin
      next_waits = 1'b0;
      for (int unsigned index = 0; index < Requests; index++) begin
        if (32'(index) < 32'(sent_q[copy]) && request[index].write != next.write &&
            request[index].line == next.line && !u_check.read_seen_q[copy][index] &&
            !u_check.write_seen_q[copy][index]) begin
          next_waits = 1'b1;
        end
      end
    end

    always_comb begin
      lreq_valid[copy][PartPort] = part_valid_i[copy] && (32'(sent_q[copy]) < Requests) &&
          !next_waits;
      lreq[copy][PartPort] = '0;
      lreq[copy][PartPort].write = next.write;
      lreq[copy][PartPort].stash = next.write && next.stash;
      lreq[copy][PartPort].pid = part;
      lreq[copy][PartPort].line = next.line;
      lreq[copy][PartPort].mask = next.write ? next.mask : '0;
      lreq[copy][PartPort].tag = rob_tag_t'(sent_q[copy]);
      lreq_data[copy][PartPort] = next.data;
      for (int unsigned port = 1; port < NumPorts; port++) begin
        lreq_valid[copy][port] = other_valid_i[copy][port];
        lreq[copy][port] = other_i[copy][port];
        lreq_data[copy][port] = other_data_i[copy][port];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) sent_q[copy] <= '0;
      else if (part_send[copy]) sent_q[copy] <= sent_q[copy] + 1'b1;
    end
  end

  // INPUT CONTRACT
  // Every line hashes to this slice. The watched partition owns its clusters
  // alone, and the other partitions use line addresses with the top bit set,
  // which the watched one never does. Only the low LineBits of an address and
  // the low DataBits of another partition's write data are free, which leaves
  // 16 lines that hash here on each side and keeps a leak of foreign data
  // visible.
  // No maintenance, rekey or REASSIGN runs, no SAE occurs in either copy, and
  // memory keeps every line written.
  // RAND_KEY is loaded once, in the first cycle after reset, and never again.
  // Noninterference is claimed only between two loads, because a load cuts
  // every stream at one moment, and before the first one a miss reads
  // through or allocates depending on when it reaches K.
  logic first_q = 1'b1;  // formal start only
  logic started_q = 1'b0;  // formal start only

  always_ff @(posedge clk_i) begin
    first_q   <= 1'b0;
    started_q <= rst_ni;
  end

  settings_contract #(
      .Cfg(Cfg)
  ) u_settings (
      .part_cfg_i   (settings.part),
      .rsv_ways_i   (settings.rsv_ways),
      .rekey_share_i(settings.rekey_share)
  );

  for (genvar copy = 0; copy < Copies; copy++) begin : g_contract
    request_contract u_requests (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .lreq_valid_i(lreq_valid[copy]),
        .lreq_i      (lreq[copy]),
        .lreq_data_i (lreq_data[copy]),
        .lreq_ready_i(lreq_ready[copy])
    );
  end

  always_comb begin
    assume (rand_key_load_i == (rst_ni && !started_q));
    assume (32'(part) < NumParts);
    for (int unsigned index = 0; index < Requests; index++) begin
      assume (!request[index].line[LineAddrW-1]);
      assume (request[index].line[LineAddrW-2:LineBits] == '0);
    end
    for (int unsigned copy = 0; copy < Copies; copy++) begin
      for (int unsigned port = 1; port < NumPorts; port++) begin
        assume (other_i[copy][port].pid != part);
        assume (other_i[copy][port].line[LineAddrW-1]);
        assume (other_i[copy][port].line[LineAddrW-2:LineBits] == '0);
        assume (other_data_i[copy][port][DataW-1:DataBits] == '0);
      end
      assume (!evt[copy].sae);
      assume (!memory_full[copy]);
    end
  end

  // WARM START
  // Both copies start at rest, with any lines resident that the warm-start
  // taps allow. Every valid tag is of epoch 0, in the set that key 0 gives its
  // line, and a line lies in the address range of the partition that owns its
  // cluster. The watched partition's tags, reverse pointers and lines are the
  // same in both copies, and those of the other partition are free in each.
  localparam int unsigned Sets = Cfg.TagSets;
  localparam int unsigned Ways = Cfg.BaseWays + Cfg.ReserveWays;
  localparam int unsigned Banks = Cfg.TagBanks;
  localparam int unsigned Lines = Cfg.LinesPerCluster;

  cb_tag_entry_t [Copies-1:0][NumSkews-1:0][Sets-1:0][Ways-1:0] entry;
  logic          [Copies-1:0][NumSkews-1:0][Sets-1:0][Ways-1:0] entry_mine;

  assign entry[0] = g_copy[0].u_copy.u_slice.u_warm_taps.entry;
  assign entry[1] = g_copy[1].u_copy.u_slice.u_warm_taps.entry;

  always_comb begin
    for (int unsigned copy = 0; copy < Copies; copy++) begin
      for (int unsigned skew = 0; skew < NumSkews; skew++) begin
        for (int unsigned set = 0; set < Sets; set++) begin
          for (int unsigned way = 0; way < Ways; way++) begin
            cb_tag_entry_t tag;
            tag = entry[copy][skew][set][way];
            entry_mine[copy][skew][set][way] = tag.valid &&
                settings.part[part].clusters[tag.fwd[LineInClusterW+:ClusterW]];
            if (first_q && tag.valid) begin
              assume (!tag.epoch);
              assume (proof_pkg::fold_index('0, tag.line, skew, Sets) == set_t'(set));
              assume (tag.line[LineAddrW-1] == !entry_mine[copy][skew][set][way]);
              assume (tag.line[LineAddrW-2:LineBits] == '0);
            end
          end
        end
      end
    end
    if (first_q) assume (entry_mine[0] == entry_mine[1]);
  end

  for (genvar skew = 0; skew < NumSkews; skew++) begin : g_same_tags
    for (genvar set = 0; set < Sets; set++) begin : g_set
      for (genvar way = 0; way < Ways; way++) begin : g_way
        always_comb begin
          if (first_q && entry_mine[0][skew][set][way]) begin
            assume (g_copy[0].u_copy.u_slice.u_tag.g_skew[skew].g_bank[set%Banks].u_bank.g_way[way].u_ram.g_model.memory_q[set/Banks] ==
                    g_copy[1].u_copy.u_slice.u_tag.g_skew[skew].g_bank[set%Banks].u_bank.g_way[way].u_ram.g_model.memory_q[set/Banks]);
          end
        end
      end
    end
  end

  for (genvar cluster = 0; cluster < Clusters; cluster++) begin : g_same_lines
    for (genvar line = 0; line < Lines; line++) begin : g_line
      always_comb begin
        if (first_q && settings.part[part].clusters[cluster]) begin
          assume (g_copy[0].u_copy.u_slice.u_data.g_cluster[cluster].u_rptr_bank.u_ram.g_model.memory_q[line] ==
                  g_copy[1].u_copy.u_slice.u_data.g_cluster[cluster].u_rptr_bank.u_ram.g_model.memory_q[line]);
          assume (g_copy[0].u_copy.u_slice.u_data.g_cluster[cluster].u_data_bank.u_ram.g_model.memory_q[line] ==
                  g_copy[1].u_copy.u_slice.u_data.g_cluster[cluster].u_data_bank.u_ram.g_model.memory_q[line]);
        end
      end
    end
  end

  // CHECKS
  logic [Requests-1:0] request_write;

  for (genvar index = 0; index < Requests; index++) begin : g_kind
    assign request_write[index] = request[index].write;
  end

  ni_check #(
      .Requests(Requests),
      .PartPort(PartPort)
  ) u_check (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .part_i   (part),
      .write_i  (request_write),
      .send_i   (part_send),
      .commit_i (commit),
      .evt_i    (evt),
      .rd_fire_i(rsp_rd_valid),
      .rd_i     (rsp_rd),
      .wr_fire_i(rsp_wr_valid),
      .wr_i     (rsp_wr)
  );

  ni_decisions #(
      .Requests(Requests),
      .PartPort(PartPort)
  ) u_decisions (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .part_i (part),
      .clean_i(u_check.clean_q),
      .taps_i ({g_copy[1].u_copy.decision_taps, g_copy[0].u_copy.decision_taps})
  );

  // REACHABILITY
  // Goals are watched where both copies have answered or decided, except the
  // other partition's miss, which is watched in copy 0 at cb_mshr_k.
  logic [Requests-1:0] claim_both;
  logic [Requests-1:0] victim_both;
  logic [Requests-1:0] written_both;

  for (genvar index = 0; index < Requests; index++) begin : g_decided
    logic both;

    assign both = u_decisions.decided[0][index] && u_decisions.decided[1][index];
    assign claim_both[index] = both && u_decisions.decision_view[0][index].claim &&
        !u_decisions.decision_view[0][index].victim;
    assign victim_both[index] = both && u_decisions.decision_view[0][index].claim &&
        u_decisions.decision_view[0][index].victim;
    assign written_both[index] = u_decisions.written_seen[0][index] &&
        u_decisions.written_seen[1][index];
  end

  logic [Requests-1:0] miss_read;

  for (genvar index = 0; index < Requests; index++) begin : g_miss
    assign miss_read[index] = u_check.outcome_seen_q[0][index] &&
        u_check.outcome_q[0][index].miss && u_check.read_seen_q[0][index];
  end

  // Other partition served while the watched one waits. A read miss of the
  // other partition is recorded by its port and tag when it leaves K1, and
  // the goal is its answer, both while a request of the watched partition is
  // in flight.
  logic     part_busy;
  logic     other_miss;
  cb_op_t   k1_op;
  logic     other_miss_q;
  port_id_t other_port_q;
  rob_tag_t other_tag_q;
  logic     other_answer;

  always_comb begin
    part_busy = 1'b0;
    for (int unsigned index = 0; index < Requests; index++) begin
      if (32'(index) < 32'(sent_q[0]) && !u_check.read_seen_q[0][index] &&
          !u_check.write_seen_q[0][index]) begin
        part_busy = 1'b1;
      end
    end
  end

  assign k1_op = g_copy[0].u_copy.u_slice.u_mshr.u_k.op;
  assign other_miss = g_copy[0].u_copy.u_slice.u_mshr.u_k.k1_miss && k1_op.pid != part &&
      k1_op.kind == OpRead;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      other_miss_q <= 1'b0;
      other_port_q <= '0;
      other_tag_q  <= '0;
    end else if (!part_busy) begin
      other_miss_q <= 1'b0;
    end else if (other_miss && !other_miss_q) begin
      other_miss_q <= 1'b1;
      other_port_q <= k1_op.port;
      other_tag_q  <= k1_op.tag;
    end
  end

  assign other_answer = rsp_rd_valid[0] && rsp_rd[0].port == other_port_q &&
      rsp_rd[0].tag == other_tag_q;

  logic [4:0] goal;

  assign goal[0] = (miss_read & u_check.read_seen_q[1]) != '0;
  assign goal[1] = claim_both != '0;
  assign goal[2] = victim_both != '0;
  assign goal[3] = other_miss_q && part_busy && other_answer;
  assign goal[4] = written_both != '0;

  reach_goals #(
      .Goals(5),
      .Reach(Reach),
      .Kept (32'(GoalSet))
  ) u_reach (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .goal_i(goal)
  );

endmodule
