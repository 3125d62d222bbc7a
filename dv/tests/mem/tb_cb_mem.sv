// Unit testbench of cb_mem: AXI fields, ordering, and token-bucket rates per partition.
module tb_cb_mem;
  import cb_pkg::*;

  localparam int unsigned Watchdog = 60_000;
  localparam int unsigned Window = 256;
  localparam int unsigned MeasureCycles = 40 * Window;
  localparam int unsigned NumTested = 5;

  logic clk;
  logic rst_n;
  int unsigned cycle;
  int unsigned errors;

  cb_part_cfg_t [NumParts-1:0] part_cfg;
  cb_mem_rd_t rd;
  logic rd_ready;
  cb_mem_wr_t wr;
  logic wr_ready;
  logic [NumParts-1:0] rd_token_ok;
  logic [NumParts-1:0] wr_token_ok;
  logic [NumParts-1:0] rd_wait;
  logic [NumParts-1:0] wr_wait;
  cb_mem_rret_t rret;
  cb_mem_bret_t bret;
  cb_mem_req_t axi_req;
  cb_mem_rsp_t axi_rsp;
  logic [NumParts-1:0] stall_token;

  cb_mem #(
      .Cfg(CbCfgFull)
  ) u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .part_cfg_i   (part_cfg),
      .rd_i         (rd),
      .rd_ready_o   (rd_ready),
      .wr_i         (wr),
      .wr_ready_o   (wr_ready),
      .rd_token_ok_o(rd_token_ok),
      .wr_token_ok_o(wr_token_ok),
      .rd_wait_i    (rd_wait),
      .wr_wait_i    (wr_wait),
      .rret_o       (rret),
      .bret_o       (bret),
      .axi_req_o    (axi_req),
      .axi_rsp_i    (axi_rsp),
      .stall_token_o(stall_token)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // PARTITIONS UNDER TEST: rates in lines per 256 cycles, 0 is unregulated
  int unsigned rd_rate[NumTested] = '{64, 32, 8, 1, 0};
  int unsigned wr_rate[NumTested] = '{16, 64, 0, 4, 2};
  int unsigned rd_sent[NumTested];
  int unsigned wr_sent[NumTested];
  logic measuring;
  logic part0_idle;
  logic others_idle;
  logic random_ready;
  int unsigned burst_sent;
  logic burst_count;
  int unsigned restart_rd_sent;
  int unsigned restart_wr_sent;
  logic restart_count;

  // REQUESTERS: every tested partition always has a regulated read and write
  // waiting; one with tokens is picked round robin, as the MSHRs do.
  int unsigned rd_turn;
  int unsigned wr_turn;
  logic [MemIdW-1:0] next_id;

  always_comb begin
    rd = '0;
    wr = '0;
    rd_wait = '0;
    wr_wait = '0;
    for (int unsigned i = 0; i < NumTested; i++) begin
      rd_wait[i] = 1'b1;
      wr_wait[i] = 1'b1;
    end
    for (int unsigned offset = 0; offset < NumTested; offset++) begin
      int unsigned part;
      part = (rd_turn + offset) % NumTested;
      if (!rd.valid && rd_token_ok[part] && !(part == 0 && part0_idle) &&
          !(part != 0 && others_idle)) begin
        rd.valid = 1'b1;
        rd.pid = pid_t'(part);
        rd.regulated = 1'b1;
        rd.id = next_id;
        rd.line = line_addr_t'({part, cycle});
      end
      part = (wr_turn + offset) % NumTested;
      if (!wr.valid && wr_token_ok[part]) begin
        wr.valid = 1'b1;
        wr.pid = pid_t'(part);
        wr.regulated = 1'b1;
        wr.id = next_id ^ 7'h40;
        wr.line = line_addr_t'({part, cycle, 1'b1});
        wr.data = {16{cycle}};
        wr.strb = {2{cycle}};
      end
    end
  end

  // Sent requests, in order, for the AXI check
  cb_mem_rd_t rd_expected[$];
  cb_mem_wr_t wr_expected[$];

  always @(posedge clk) begin
    if (rst_n) begin
      if (rd.valid && rd_ready) begin
        rd_expected.push_back(rd);
        if (measuring) rd_sent[rd.pid]++;
        if (burst_count && rd.pid == 0) burst_sent++;
        if (restart_count && rd.pid == 4) restart_rd_sent++;
        rd_turn <= (int'(rd.pid) + 1) % NumTested;
        next_id <= next_id + 1'b1;
      end
      if (wr.valid && wr_ready) begin
        wr_expected.push_back(wr);
        if (measuring) wr_sent[wr.pid]++;
        if (restart_count && wr.pid == 2) restart_wr_sent++;
        wr_turn <= (int'(wr.pid) + 1) % NumTested;
      end
    end
  end

  // MEMORY SIDE: random ready, responses one cycle after the address
  logic [MemIdW-1:0] r_id_q;
  logic r_pending_q;
  logic [MemIdW-1:0] b_id_q;
  logic b_pending_q;
  cb_mem_ax_t aw_sent[$];
  logic [2:0] ready_q;

  always @(posedge clk) begin
    for (int i = 0; i < 3; i++) ready_q[i] <= !random_ready || ($urandom_range(3) != 0);
  end

  always_comb begin
    axi_rsp = '0;
    axi_rsp.ar_ready = ready_q[0];
    axi_rsp.aw_ready = ready_q[1];
    axi_rsp.w_ready = ready_q[2];
    axi_rsp.r_valid = r_pending_q;
    axi_rsp.r.id = r_id_q;
    axi_rsp.r.last = 1'b1;
    axi_rsp.b_valid = b_pending_q;
    axi_rsp.b.id = b_id_q;
  end

  always @(posedge clk) begin
    r_pending_q <= 1'b0;
    b_pending_q <= 1'b0;
    if (rst_n && axi_req.ar_valid && axi_rsp.ar_ready) begin
      cb_mem_rd_t expected;
      expected = rd_expected.pop_front();
      if (axi_req.ar.id != expected.id || axi_req.ar.addr != {expected.line, 6'b0} ||
          axi_req.ar.len != 0 || axi_req.ar.size != 3'd6 || axi_req.ar.burst != BurstIncr) begin
        $display("ERROR AR id %h addr %h len %0d size %0d, expected id %h line %h", axi_req.ar.id,
                 axi_req.ar.addr, axi_req.ar.len, axi_req.ar.size, expected.id, expected.line);
        errors++;
      end
      r_pending_q <= 1'b1;
      r_id_q <= axi_req.ar.id;
    end
    if (rst_n && axi_req.aw_valid && axi_rsp.aw_ready) aw_sent.push_back(axi_req.aw);
    if (rst_n && axi_req.w_valid && axi_rsp.w_ready) begin
      cb_mem_wr_t expected;
      cb_mem_ax_t aw;
      expected = wr_expected.pop_front();
      if (aw_sent.size() == 0) begin
        $display("ERROR W beat before its AW");
        errors++;
      end else begin
        aw = aw_sent.pop_front();
        if (aw.id != expected.id || aw.addr != {expected.line, 6'b0} ||
            axi_req.w.data != expected.data || axi_req.w.strb != expected.strb ||
            !axi_req.w.last) begin
          $display("ERROR AW/W id %h addr %h, expected id %h line %h", aw.id, aw.addr, expected.id,
                   expected.line);
          errors++;
        end
      end
      b_pending_q <= 1'b1;
      b_id_q <= expected.id;
    end
    if (rst_n && rret.valid != r_pending_q) errors++;
    if (rst_n && bret.valid != b_pending_q) errors++;
  end

  // WATCHDOG
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) begin
      $display("FAIL tb_cb_mem: cycle watchdog");
      $finish;
    end
  end

  function automatic int unsigned expected_lines(int unsigned rate);
    return rate * MeasureCycles / Window;
  endfunction

  task automatic check_rate(string direction, int unsigned part, int unsigned rate,
                            int unsigned sent);
    int unsigned expected;
    if (rate == 0) begin
      // Unregulated: it takes what the others leave, far above any regulated share
      if (sent < MeasureCycles / 8) begin
        $display("ERROR %s partition %0d unregulated sent only %0d", direction, part, sent);
        errors++;
      end
      $display("tb_cb_mem: %s partition %0d unregulated, %0d lines", direction, part, sent);
      return;
    end
    expected = expected_lines(rate);
    $display("tb_cb_mem: %s partition %0d rate %0d/256: %0d lines, expected %0d", direction, part,
             rate, sent, expected);
    // Tokens earned in the window plus at most one banked window bound it from above.
    // Demand never stops and memory has spare bandwidth, so it reaches 95% of its rate.
    if (sent * 100 < expected * 95 || sent > expected + rate + 1) begin
      $display("ERROR %s partition %0d sent %0d lines, expected %0d to %0d", direction, part, sent,
               expected * 95 / 100, expected + rate + 1);
      errors++;
    end
  endtask

  initial begin
    void'($urandom(32'h5eed_0003));
    errors = 0;
    cycle = 0;
    // Fall from high, so that the reset stages see an edge whatever the
    // random start value of rst_n
    rst_n = 1'b1;
    #0 rst_n = 1'b0;
    measuring = 1'b0;
    part0_idle = 1'b0;
    others_idle = 1'b0;
    random_ready = 1'b1;
    burst_count = 1'b0;
    burst_sent = 0;
    restart_count = 1'b0;
    rd_turn = 0;
    wr_turn = 0;
    next_id = '0;
    r_pending_q = 1'b0;
    b_pending_q = 1'b0;
    part_cfg = '0;
    for (int unsigned i = 0; i < NumTested; i++) begin
      part_cfg[i].rd_tokens = TokenW'(rd_rate[i]);
      part_cfg[i].wr_tokens = TokenW'(wr_rate[i]);
    end
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    repeat (2 * Window) @(posedge clk);
    measuring <= 1'b1;
    repeat (MeasureCycles) @(posedge clk);
    measuring <= 1'b0;
    repeat (20) @(posedge clk);

    // Every partition always has a request waiting, so its bucket never fills and
    // it sends exactly at its rate.
    for (int unsigned i = 0; i < NumTested; i++) begin
      check_rate("read", i, rd_rate[i], rd_sent[i]);
      check_rate("write", i, wr_rate[i], wr_sent[i]);
    end
    // An idle partition banks at most one window of tokens
    part0_idle <= 1'b1;
    repeat (4 * Window) @(posedge clk);
    others_idle  <= 1'b1;
    random_ready <= 1'b0;
    repeat (4) @(posedge clk);
    part0_idle  <= 1'b0;
    burst_count <= 1'b1;
    // One window banked plus 128 cycles at the rate: 64 + 32 lines, where the port
    // alone would allow 128.
    repeat (128) @(posedge clk);
    burst_count <= 1'b0;
    $display("tb_cb_mem: read partition 0 after idling: %0d lines in 128 cycles, expected 96",
             burst_sent);
    if (burst_sent < 95 || burst_sent > 97) begin
      $display("ERROR read partition 0 burst %0d lines, expected 95 to 97", burst_sent);
      errors++;
    end
    repeat (20) @(posedge clk);

    // A bucket given a rate starts empty, also when a transaction issues in the
    // cycle the rate arrives. Partition 4 reads and partition 2 writes unregulated
    // until then.
    others_idle  <= 1'b0;
    random_ready <= 1'b1;
    restart_rd_sent = 0;
    restart_wr_sent = 0;
    @(negedge clk);
    while (!(rd.valid && rd_ready && rd.pid == 4)) @(negedge clk);
    part_cfg[4].rd_tokens = 9'd8;
    restart_count = 1'b1;
    @(negedge clk);
    while (!(wr.valid && wr_ready && wr.pid == 2)) @(negedge clk);
    part_cfg[2].wr_tokens = 9'd8;
    restart_wr_sent = 0;
    repeat (2 * Window) @(negedge clk);
    restart_count = 1'b0;
    // From empty at 8 lines per window: 16 lines in two windows, and the one of the
    // cycle of the write. A full bucket would add 8.
    $display("tb_cb_mem: after a rate of 8 from 0: %0d reads and %0d writes in 512 cycles",
             restart_rd_sent, restart_wr_sent);
    if (restart_rd_sent < 15 || restart_rd_sent > 18 || restart_wr_sent < 15 ||
        restart_wr_sent > 18) begin
      $display("ERROR bucket not empty after a rate from 0: %0d reads, %0d writes",
               restart_rd_sent, restart_wr_sent);
      errors++;
    end
    repeat (20) @(posedge clk);

    if (rd_expected.size() > 4 || wr_expected.size() > 4) begin
      $display("ERROR requests left unsent: %0d reads, %0d writes", rd_expected.size(),
               wr_expected.size());
      errors++;
    end

    if (errors != 0) $display("FAIL tb_cb_mem: %0d errors", errors);
    else $display("PASS tb_cb_mem");
    $finish;
  end

endmodule
