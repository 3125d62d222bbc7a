// Two slices with the proofs' checkers, under random traffic in simulation.
module tb_slice_pair;
  import cb_pkg::*;

  // Eight lines per cluster, so the watched partition evicts often, and short
  // partition queues, so a pause in the traffic drains them
  function automatic cb_cfg_t pair_cfg();
    cb_cfg_t cfg;
    cfg = CbCfgReduced;
    cfg.LinesPerCluster = 8;
    cfg.PartQueueDepth = 4;
    return cfg;
  endfunction

  localparam cb_cfg_t Cfg = pair_cfg();
  localparam int unsigned Copies = 2;
  localparam int unsigned Requests = 64;
  localparam int unsigned Reads = 8;
  localparam int unsigned Kept = 256;
  localparam int unsigned PartPort = 0;
  localparam int unsigned PartLines = 24;  // three times the partition's one cluster
  localparam int unsigned OtherLines = 96;
  localparam int unsigned CycleLimit = 60000;
  localparam int unsigned IdleEvery = 500;
  localparam int unsigned IdleFor = 150;
  localparam pid_t Part = 4'd0;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // SETTINGS
  // Partition 0 is watched and owns cluster 0. Partitions 1 to 3 own one
  // cluster each, and partition 4 owns none, so it reads through.
  cb_cfg_regs_t cfg;
  line_t        image;
  logic         rekeys;
  logic         maintenance;
  logic         alone;  // partition 0 alone, one request at a time, no back-pressure
  int unsigned  rekey_at     [2];

  initial begin
    rekeys = $test$plusargs("rekey");
    maintenance = $test$plusargs("maint");
    alone = $test$plusargs("alone");
    rekey_at[0] = $urandom_range(100, 1500);
    rekey_at[1] = $urandom_range(100, 1500);
    void'($value$plusargs("rekey_at0=%d", rekey_at[0]));
    void'($value$plusargs("rekey_at1=%d", rekey_at[1]));
    cfg = '0;
    for (int unsigned part = 0; part < 5; part++) begin
      cfg.part[part].weight = WeightW'(1 + part);
      cfg.part[part].mshr_min = MshrCountW'(1);
      cfg.part[part].mshr_max = MshrCountW'(4);
      cfg.part[part].rd_tokens = TokenW'(64);
      cfg.part[part].wr_tokens = TokenW'(64);
      if (part < Cfg.Clusters) cfg.part[part].clusters[part] = 1'b1;
    end
    cfg.rand_key = {$urandom, $urandom, $urandom, $urandom};
    cfg.key_next = {$urandom, $urandom, $urandom, $urandom};
    cfg.rekey_share = ShareW'(4);
    cfg.rsv_ways = WayW'(Cfg.ReserveWays);
  end

  // WATCHED REQUESTS
  typedef struct packed {
    logic       write;
    line_addr_t line;
    strb_t      mask;
    line_t      data;
  } request_t;

  request_t [Requests-1:0] request;
  logic     [Requests-1:0] request_write;
  line_t    [Requests-1:0] expected;  // read data after every earlier write of the list

  // Every line must hash to slice 0, which the low two bits are set to do
  function automatic line_addr_t routed(line_addr_t line);
    return line ^ line_addr_t'(slice_of(line));
  endfunction

  function automatic line_addr_t part_line(int unsigned index);
    return routed(line_addr_t'(42'h154 + 42'(index) * 42'h1_0404));
  endfunction

  function automatic line_addr_t other_line(int unsigned index);
    return routed({1'b1, (LineAddrW - 1)'(42'h2a4 + 42'(index) * 42'h3_0404)});
  endfunction

  function automatic line_t random_line();
    line_t value;
    for (int unsigned word = 0; word < DataW / 32; word++) value[word*32+:32] = $urandom;
    return value;
  endfunction

  function automatic strb_t random_mask();
    strb_t mask;
    mask = {$urandom, $urandom};
    return ($urandom_range(0, 1) == 0) ? '1 : mask;
  endfunction

  initial begin
    image = random_line();
    for (int unsigned index = 0; index < Requests; index++) begin
      request[index].write = $urandom_range(0, 9) < 3;
      request[index].line = part_line($urandom_range(0, PartLines - 1));
      request[index].mask = request[index].write ? random_mask() : '0;
      request[index].data = random_line();
      request_write[index] = request[index].write;
    end
    for (int unsigned index = 0; index < Requests; index++) begin
      expected[index] = image ^ line_t'({WordsPerLine{22'(request[index].line),
                                                       42'(request[index].line)}});
      for (int unsigned earlier = 0; earlier < index; earlier++) begin
        if (request[earlier].write && request[earlier].line == request[index].line) begin
          for (int unsigned byte_index = 0; byte_index < StrbW; byte_index++) begin
            if (request[earlier].mask[byte_index]) begin
              expected[index][8*byte_index+:8] = request[earlier].data[8*byte_index+:8];
            end
          end
        end
      end
    end
  end

  // A request waits until every earlier request of the other channel to its
  // line is answered, because a read and a write in flight together may or
  // may not see each other.
  function automatic logic next_waits(int unsigned copy, int unsigned next);
    next_waits = 1'b0;
    for (int unsigned index = 0; index < next; index++) begin
      if (request[index].write != request[next].write &&
          request[index].line == request[next].line && !u_check.read_seen_q[copy][index] &&
          !u_check.write_seen_q[copy][index]) begin
        next_waits = 1'b1;
      end
    end
  endfunction

  function automatic logic answered_all(int unsigned copy, int unsigned next);
    answered_all = 1'b1;
    for (int unsigned index = 0; index < next; index++) begin
      if (!u_check.read_seen_q[copy][index] && !u_check.write_seen_q[copy][index]) begin
        answered_all = 1'b0;
      end
    end
  endfunction

  // COPIES
  logic          [Copies-1:0][NumPorts-1:0] lreq_valid;
  cb_lreq_t      [Copies-1:0][NumPorts-1:0] lreq;
  line_t         [Copies-1:0][NumPorts-1:0] lreq_data;
  logic          [Copies-1:0][NumPorts-1:0] lreq_ready;
  logic          [Copies-1:0]               rsp_rd_valid;
  cb_slc_rdrsp_t [Copies-1:0]               rsp_rd;
  logic          [Copies-1:0]               rd_ready;
  logic          [Copies-1:0]               rsp_wr_valid;
  cb_slc_wrack_t [Copies-1:0]               rsp_wr;
  logic          [Copies-1:0]               wr_ready;
  cb_commit_t    [Copies-1:0]               commit;
  cb_slice_evt_t [Copies-1:0]               evt;
  cb_slice_status_t [Copies-1:0]            status;
  cb_maint_cmd_t [Copies-1:0]               maint;
  cb_cfg_regs_t  [Copies-1:0]               copy_cfg;
  logic          [Copies-1:0]               part_send;
  logic          [Copies-1:0]               memory_full;
  logic          [Copies-1:0][7:0]          memory_choice;
  logic          [Copies-1:0][$clog2(Reads)-1:0] read_pick;
  logic          [Copies-1:0][6:0]          sent;
  logic                                     idle;
  int unsigned                              cycle;

  for (genvar copy = 0; copy < Copies; copy++) begin : g_copy
    slice_copy #(
        .Cfg  (Cfg),
        .Reads(Reads),
        .Kept (Kept)
    ) u_copy (
        .clk_i         (clk),
        .rst_ni        (rst_n),
        .lreq_valid_i  (lreq_valid[copy]),
        .lreq_i        (lreq[copy]),
        .lreq_data_i   (lreq_data[copy]),
        .lreq_ready_o  (lreq_ready[copy]),
        .cfg_i         (copy_cfg[copy]),
        .rsp_rd_valid_o(rsp_rd_valid[copy]),
        .rsp_rd_o      (rsp_rd[copy]),
        .rsp_rd_ready_i(rd_ready[copy]),
        .rsp_wr_valid_o(rsp_wr_valid[copy]),
        .rsp_wr_o      (rsp_wr[copy]),
        .rsp_wr_ready_i(wr_ready[copy]),
        .commit_o      (commit[copy]),
        .evt_o         (evt[copy]),
        .maint_i       (maint[copy]),
        .status_o      (status[copy]),
        .refill_i      ('1),
        .image_i       (image),
        .ar_accept_i   (memory_choice[copy][0]),
        .aw_accept_i   (memory_choice[copy][1]),
        .w_accept_i    (memory_choice[copy][2]),
        .r_answer_i    (memory_choice[copy][3]),
        .r_pick_i      (read_pick[copy]),
        .b_answer_i    (memory_choice[copy][4]),
        .memory_full_o (memory_full[copy])
    );

    memory_room_a :
    assert property (@(posedge clk) disable iff (!rst_n) !memory_full[copy]);

    // A response is always taken. The ready only allows one in the next cycle.
    rd_after_ready_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        !rsp_rd_valid[copy] || $past(rd_ready[copy]));

    wr_after_ready_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        !rsp_wr_valid[copy] || $past(wr_ready[copy]));

    // Partition 0's lines are its own, so each read sees the list's earlier writes
    part_read_data_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(rsp_rd_valid[copy] && rsp_rd[copy].port == port_id_t'(PartPort)) ||
        rsp_rd[copy].data == expected[rsp_rd[copy].tag]);

    assign part_send[copy] = lreq_valid[copy][PartPort] && lreq_ready[copy][PartPort];

    // TRAFFIC
    // A request stays until it is taken. Partition 0 sends its list in order
    // on port 0, and the others send random lines of their own on ports 1 to 3.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        lreq_valid[copy] <= '0;
        lreq[copy] <= '0;
        lreq_data[copy] <= '0;
        sent[copy] <= '0;
      end else begin
        if (part_send[copy]) sent[copy] <= sent[copy] + 1'b1;
        for (int unsigned port = 0; port < NumPorts; port++) begin
          if (!lreq_valid[copy][port] || lreq_ready[copy][port]) begin
            lreq_valid[copy][port] <= 1'b0;
            if (port == PartPort) begin
              automatic int unsigned next = 32'(sent[copy]) + 32'(part_send[copy]);
              if (!idle && next < Requests && !next_waits(copy, next) &&
                  (alone ? answered_all(copy, next) : $urandom_range(0, 3) != 0)) begin
                lreq_valid[copy][port] <= 1'b1;
                lreq[copy][port] <= '{
                    write: request[next].write,
                    stash: 1'b0,
                    pid: Part,
                    line: request[next].line,
                    mask: request[next].mask,
                    tag: rob_tag_t'(next)
                };
                lreq_data[copy][port] <= request[next].data;
              end
            end else if (!idle && !alone && $urandom_range(0, 2) == 0) begin
              automatic logic write = $urandom_range(0, 2) == 0;
              lreq_valid[copy][port] <= 1'b1;
              lreq[copy][port] <= '{
                  write: write,
                  stash: write && $urandom_range(0, 7) == 0,
                  pid: pid_t'($urandom_range(1, 4)),
                  line: other_line($urandom_range(0, OtherLines - 1)),
                  mask: write ? random_mask() : '0,
                  tag: rob_tag_t'($urandom)
              };
              lreq_data[copy][port] <= random_line();
            end
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      rd_ready[copy] <= idle || alone || $urandom_range(0, 4) != 0;
      wr_ready[copy] <= idle || alone || $urandom_range(0, 4) != 0;
      // In a pause memory answers every read within Reads cycles
      memory_choice[copy] <= (alone || idle) ? 8'hff : 8'($urandom);
      read_pick[copy] <= alone ? '0 : idle ? ($clog2(Reads))'(cycle) : ($clog2(Reads))'($urandom);
    end

    // REKEYS AND MAINTENANCE
    // Each copy rekeys once at a time of its own, and maintenance touches only
    // the other partitions.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        maint[copy] <= '0;
        copy_cfg[copy] <= '0;
      end else begin
        copy_cfg[copy] <= cfg;
        copy_cfg[copy].rand_key_load <= cycle == 2;
        copy_cfg[copy].rekey_start <= rekeys && cycle == rekey_at[copy];
        maint[copy] <= '0;
        // Commands start only in the first half of each period, so that the
        // pause at its end finds the slice quiet.
        if (maintenance && !status[copy].maint.busy && !maint[copy].start &&
            (cycle % IdleEvery) < IdleEvery / 2 && $urandom_range(0, 149) == 0) begin
          maint[copy].start <= 1'b1;
          maint[copy].op <= maint_op_e'($urandom_range(0, 2));
          maint[copy].scope <= ($urandom_range(0, 1) == 0) ? ScopeAddr : ScopePart;
          maint[copy].pid <= pid_t'($urandom_range(1, 3));
          maint[copy].line <= other_line($urandom_range(0, OtherLines - 1));
        end
      end
    end
  end

  // CHECKS
  ni_check #(
      .Requests(Requests),
      .PartPort(PartPort)
  ) u_check (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .part_i   (Part),
      .write_i  (request_write),
      .send_i   (part_send),
      .commit_i (commit),
      .evt_i    (evt),
      .rd_fire_i(rsp_rd_valid),
      .rd_i     (rsp_rd),
      .wr_fire_i(rsp_wr_valid),
      .wr_i     (rsp_wr)
  );

  // Decisions of partition 0, compared as the later copy makes each
  ni_decisions #(
      .Requests(Requests),
      .PartPort(PartPort)
  ) u_decisions (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .part_i (Part),
      .clean_i(u_check.clean_q),
      .taps_i ({g_copy[1].u_copy.decision_taps, g_copy[0].u_copy.decision_taps})
  );

  // LATENCY
  // From the request handshake to its answer, for reads of partition 0 in copy 0
  int unsigned sent_at[Requests];
  int unsigned hit_latency[2];
  int unsigned miss_latency[2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit_latency <= '{32'hffff_ffff, 0};
      miss_latency <= '{32'hffff_ffff, 0};
    end else begin
      if (part_send[0]) sent_at[sent[0][5:0]] <= cycle;
      if (u_check.part_read[0]) begin
        automatic int unsigned took = cycle - sent_at[rsp_rd[0].tag];
        if (u_check.outcome_q[0][rsp_rd[0].tag].hit) begin
          if (took < hit_latency[0]) hit_latency[0] <= took;
          if (took > hit_latency[1]) hit_latency[1] <= took;
        end else begin
          if (took < miss_latency[0]) miss_latency[0] <= took;
          if (took > miss_latency[1]) miss_latency[1] <= took;
        end
      end
    end
  end

  // RUN
  logic [Copies-1:0] answered;
  int unsigned quiet_checks;
  int unsigned rekeys_done;

  for (genvar copy = 0; copy < Copies; copy++) begin : g_done
    assign answered[copy] = (u_check.read_seen_q[copy] | u_check.write_seen_q[copy]) == '1;
  end

  int unsigned claims_compared;
  int unsigned victims_compared;
  int unsigned writes_compared;

  always_comb begin
    claims_compared = 0;
    victims_compared = 0;
    writes_compared = 0;
    for (int unsigned index = 0; index < Requests; index++) begin
      if (u_decisions.decided_q[0][index] && u_decisions.decided_q[1][index] &&
          u_decisions.decision_q[0][index].claim) begin
        if (u_decisions.decision_q[0][index].victim) victims_compared++;
        else claims_compared++;
      end
      if (u_decisions.written_seen_q[0][index] && u_decisions.written_seen_q[1][index]) begin
        writes_compared++;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet_checks <= 0;
      rekeys_done <= 0;
    end else begin
      if (g_copy[0].u_copy.u_slice.u_pointer_taps.quiet) quiet_checks <= quiet_checks + 1;
      rekeys_done <= rekeys_done + 32'(evt[0].rekey_done) + 32'(evt[1].rekey_done);
    end
  end

  assign idle = (cycle % IdleEvery) >= (IdleEvery - IdleFor);

  initial begin
    rst_n = 1'b0;
    cycle = 0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    while ((answered != '1 || status[0].rekey_busy || status[1].rekey_busy ||
            32'(rekeys_done) < (rekeys ? 2 : 0)) && cycle < CycleLimit) begin
      @(posedge clk);
      cycle++;
    end
    repeat (IdleEvery) begin
      @(posedge clk);
      cycle++;
    end
    $display("tb_slice_pair: %0d cycles, %0d quiet pointer checks, %0d rekeys, SAE-free %0d",
             cycle, quiet_checks, rekeys_done, u_check.clean_q);
    $display("tb_slice_pair: %0d free-line claims, %0d victims and %0d line writes compared",
             claims_compared, victims_compared, writes_compared);
    $display("tb_slice_pair: read latency %0d to %0d cycles on a hit, %0d to %0d on a miss",
             hit_latency[0], hit_latency[1], miss_latency[0], miss_latency[1]);
    for (int unsigned copy = 0; copy < Copies; copy++) begin
      for (int unsigned index = 0; index < Requests; index++) begin
        if (!u_check.read_seen_q[copy][index] && !u_check.write_seen_q[copy][index]) begin
          $display("tb_slice_pair: copy %0d sent %0d, first unanswered request %0d (%s line %h)",
                   copy, sent[copy], index, request[index].write ? "write" : "read",
                   request[index].line);
          break;
        end
      end
    end
    if (answered != '1) $error("FAIL tb_slice_pair: partition 0 answered %b of its requests",
                               answered);
    else if (!u_check.clean_q) $error("FAIL tb_slice_pair: an SAE stopped the comparison");
    else if (claims_compared == 0 || victims_compared == 0 || writes_compared == 0)
      $error("FAIL tb_slice_pair: a kind of decision was never compared");
    else if (quiet_checks == 0) $error("FAIL tb_slice_pair: the pointers were never checked");
    else if (rekeys && rekeys_done != 2) $error("FAIL tb_slice_pair: %0d of two rekeys ended",
                                                rekeys_done);
    else $display("PASS tb_slice_pair");
    $finish;
  end

endmodule
