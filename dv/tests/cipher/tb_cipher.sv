// Unit testbench of cb_cipher: every index and random block against OpenSSL.
module tb_cipher;
  import cb_pkg::*;

  import "DPI-C" function void cb_aes128_encrypt(
    input  bit [127:0] key,
    input  bit [127:0] plain,
    output bit [127:0] cipher
  );

  localparam cb_cfg_t Cfg = CbCfgFull;
  localparam int unsigned Watchdog = 200_000;
  localparam int unsigned NumDuts = 2;  // same stream-3 schedule, different neighbour load

  logic clk;
  logic rst_n;
  int unsigned cycle;
  int unsigned errors;

  // STIMULUS SIGNALS
  logic [NumDuts-1:0] hold_front;
  logic issue_valid;
  cb_op_t issue_op;
  logic key_load;
  key_t key;
  logic next_load;
  key_t next_key;
  logic rekey_mode;
  logic rand_key_load;
  key_t rand_key;
  logic [NumParts-1:0] stream_en;
  cb_rand_pop_t [NumDuts-1:0] rand_pop;
  cb_pipe_t [NumDuts-1:0] c11;
  logic [NumDuts-1:0][NumStreams-1:0] rand_avail;
  rand_t [NumDuts-1:0][NumStreams-1:0] rand_head;

  for (genvar d = 0; d < NumDuts; d++) begin : gen_dut
    cb_cipher #(
        .Cfg    (Cfg),
        .SliceId(d)
    ) u_dut (
        .clk_i          (clk),
        .rst_ni         (rst_n),
        .hold_front_i   (hold_front[d]),
        .issue_valid_i  (issue_valid),
        .issue_op_i     (issue_op),
        .c11_o          (c11[d]),
        .key_load_i     (key_load),
        .key_i          (key),
        .next_load_i    (next_load),
        .next_key_i     (next_key),
        .rekey_mode_i   (rekey_mode),
        .rand_key_load_i(rand_key_load),
        .rand_key_i     (rand_key),
        .stream_en_i    (stream_en),
        .rand_pop_i     (rand_pop[d]),
        .rand_avail_o   (rand_avail[d]),
        .rand_head_o    (rand_head[d]),
        .rand_slot_i    (issue_valid && (issue_op.kind inside {OpWalk, OpReloc})),
        .empty_o        (),
        .key_busy_o     ()
    );
  end

  initial clk = 1'b0;
  always #1 clk = !clk;

  // REFERENCE STATE
  key_t current_key;
  key_t current_next_key;
  key_t current_rand_key;
  line_addr_t issued_lines[$];
  op_kind_e issued_kinds[$];
  int unsigned checked_next;
  int unsigned walker_slots;
  longint unsigned counter_model[NumDuts][NumStreams];
  int unsigned word_model[NumDuts][NumStreams];
  int unsigned checked_index;
  int unsigned checked_draws;
  int unsigned stream3_pops[NumDuts];

  function automatic block_t aes(key_t k, block_t plain);
    bit [127:0] result;
    cb_aes128_encrypt(k, plain, result);
    return result;
  endfunction

  function automatic rand_t expected_draw(int unsigned d, int unsigned stream);
    block_t plain;
    block_t cipher;
    plain  = {8'(stream), 8'(d), 48'b0, 64'(counter_model[d][stream])};
    cipher = aes(current_rand_key, plain);
    return cipher[RandW*word_model[d][stream]+:RandW];
  endfunction

  task automatic consume_draw(int unsigned d, int unsigned stream);
    rand_t expected;
    expected = expected_draw(d, stream);
    if (rand_head[d][stream] !== expected) begin
      $display("ERROR dut %0d stream %0d block %0d word %0d: got %h expected %h", d, stream,
               counter_model[d][stream], word_model[d][stream], rand_head[d][stream], expected);
      errors++;
    end
    checked_draws++;
    if (word_model[d][stream] == 3) begin
      word_model[d][stream] = 0;
      counter_model[d][stream]++;
    end else begin
      word_model[d][stream]++;
    end
  endtask

  // INDEX CHECK on dut 0 (dut 1 sees the same ops)
  always @(posedge clk) begin
    if (rst_n && c11[0].valid && !hold_front[0]) begin
      line_addr_t line;
      block_t cipher;
      if (issued_lines.size() == 0) begin
        $display("ERROR op at C11 that was never issued");
        errors++;
      end else begin
        op_kind_e kind;
        line   = issued_lines.pop_front();
        kind   = issued_kinds.pop_front();
        cipher = aes(current_key, {86'b0, line});
        if (c11[0].op.line !== line) begin
          $display("ERROR op order: line %h expected %h", c11[0].op.line, line);
          errors++;
        end
        // A walker op leaves datapath A to randomness, so only its next-key index counts
        if (!(kind inside {OpWalk, OpReloc})) begin
          for (int s = 0; s < NumSkews; s++) begin
            if (c11[0].idx[s] !== (cipher[SetW*s+:SetW] & SetW'(Cfg.TagSets - 1))) begin
              $display("ERROR line %h skew %0d idx %h expected %h", line, s, c11[0].idx[s],
                       cipher[SetW*s+:SetW]);
              errors++;
            end
          end
          checked_index++;
        end
        if (rekey_mode) begin
          cipher = aes(current_next_key, {86'b0, line});
          for (int s = 0; s < NumSkews; s++) begin
            if (c11[0].nidx[s] !== (cipher[SetW*s+:SetW] & SetW'(Cfg.TagSets - 1))) begin
              $display("ERROR line %h skew %0d next-key idx %h expected %h", line, s,
                       c11[0].nidx[s], cipher[SetW*s+:SetW]);
              errors++;
            end
          end
          if (kind == OpReloc && c11[0].op.tie !== cipher[NumSkews*SetW]) begin
            $display("ERROR line %h relocation tie %b expected %b", line, c11[0].op.tie,
                     cipher[NumSkews*SetW]);
            errors++;
          end
          checked_next++;
        end
      end
    end
  end

  // DRAW CHECK: each popped draw, in stream order
  always @(posedge clk) begin
    if (rst_n && rand_key_load) begin
      reset_models();
    end else if (rst_n) begin
      for (int d = 0; d < NumDuts; d++) begin
        if (rand_pop[d].part_pop) consume_draw(d, int'(rand_pop[d].part_pid));
        if (rand_pop[d].sys_pop) consume_draw(d, SysStream);
        if (rand_pop[d].part_pop && rand_pop[d].part_pid == 4'd3) stream3_pops[d]++;
      end
      // Stream 3 must see the same refill timing whatever the neighbours draw
      if (rand_avail[0][3] !== rand_avail[1][3]) begin
        $display("ERROR cycle %0d stream 3 availability differs with neighbour load", cycle);
        errors++;
      end
    end
  end

  // POP DRIVER: dut 0 pops only stream 3, dut 1 pops stream 3 and every neighbour
  logic neighbour_load;
  logic pops_on;
  always_comb begin
    rand_pop = '0;
    if (!pops_on) begin
    end else begin
      for (int d = 0; d < NumDuts; d++) begin
        if (rand_avail[d][3] && !rand_key_load) begin
          rand_pop[d].part_pop = 1'b1;
          rand_pop[d].part_pid = 4'd3;
        end
      end
      if (neighbour_load) begin
        for (int p = NumParts - 1; p >= 0; p--) begin
          if (p != 3 && rand_avail[1][p] && !rand_pop[1].part_pop && !rand_key_load) begin
            rand_pop[1].part_pop = 1'b1;
            rand_pop[1].part_pid = 4'(p);
          end
        end
        if (rand_avail[1][SysStream] && !rand_key_load) rand_pop[1].sys_pop = 1'b1;
      end
    end
  end

  task automatic reset_models();
    for (int d = 0; d < NumDuts; d++) begin
      for (int s = 0; s < NumStreams; s++) begin
        counter_model[d][s] = 0;
        word_model[d][s] = 0;
      end
    end
  endtask

  task automatic drain();
    issue_valid <= 1'b0;
    repeat (CipherStages + 4) @(posedge clk);
    while (issued_lines.size() != 0) @(posedge clk);
  endtask

  task automatic load_key(key_t new_key);
    drain();
    key_load <= 1'b1;
    key <= new_key;
    @(posedge clk);
    key_load <= 1'b0;
    current_key = new_key;
    repeat (12) @(posedge clk);
  endtask

  task automatic load_rand_key(key_t new_key);
    rand_key_load <= 1'b1;
    rand_key <= new_key;
    @(posedge clk);
    rand_key_load <= 1'b0;
    current_rand_key = new_key;
    repeat (2) @(posedge clk);
  endtask

  // The next key enters datapath B and rekey mode starts with the front empty
  task automatic enter_rekey(key_t new_key);
    drain();
    next_load <= 1'b1;
    next_key <= new_key;
    @(posedge clk);
    next_load <= 1'b0;
    current_next_key = new_key;
    repeat (12) @(posedge clk);
    rekey_mode <= 1'b1;
    @(posedge clk);
  endtask

  task automatic leave_rekey();
    drain();
    rekey_mode <= 1'b0;
    load_key(current_next_key);
  endtask

  // During a rekey a quarter of the ops are walk-reads and relocations
  task automatic run_ops(int unsigned count, int unsigned hold_percent);
    for (int unsigned i = 0; i < count; i++) begin
      issue_valid <= ($urandom_range(99) < 80);
      issue_op <= '0;
      issue_op.line <= {$urandom(), $urandom()};
      if (rekey_mode && $urandom_range(99) < 25) begin
        issue_op.kind <= $urandom_range(1) ? OpWalk : OpReloc;
      end else begin
        issue_op.kind <= OpRead;
      end
      hold_front <= ($urandom_range(99) < hold_percent) ? '1 : '0;
      @(posedge clk);
      if (issue_valid && !hold_front[0]) begin
        issued_lines.push_back(issue_op.line);
        issued_kinds.push_back(issue_op.kind);
        if (issue_op.kind inside {OpWalk, OpReloc}) walker_slots++;
      end
    end
    hold_front <= '0;
  endtask

  function automatic key_t random_key();
    return {$urandom(), $urandom(), $urandom(), $urandom()};
  endfunction

  // WATCHDOG
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) begin
      $display("FAIL tb_cipher: cycle watchdog");
      $finish;
    end
  end

  initial begin
    void'($urandom(32'h5eed_0001));
    errors = 0;
    cycle = 0;
    rst_n = 1'b0;
    hold_front = '0;
    issue_valid = 1'b0;
    issue_op = '0;
    key_load = 1'b0;
    key = '0;
    next_load = 1'b0;
    next_key = '0;
    rekey_mode = 1'b0;
    current_next_key = '0;
    checked_next = 0;
    walker_slots = 0;
    rand_key_load = 1'b0;
    rand_key = '0;
    stream_en = 16'b0000_0000_0010_1001;
    neighbour_load = 1'b0;
    pops_on = 1'b1;
    current_key = '0;
    current_rand_key = '0;
    reset_models();
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (12) @(posedge clk);

    // Zero keys after reset
    run_ops(400, 20);
    drain();

    // Random keys and key changes under traffic
    for (int round = 0; round < 6; round++) begin
      load_key(random_key());
      load_rand_key(random_key());
      neighbour_load = (round % 2) == 1;
      stream_en = 16'($urandom()) | 16'h0008;
      run_ops(600, 30);
    end
    drain();

    // Rekeys under traffic: next-key indices, relocation ties, and draws made
    // in the walker's slots only
    for (int round = 0; round < 3; round++) begin
      enter_rekey(random_key());
      neighbour_load = (round % 2) == 0;
      run_ops(800, 20);
      leave_rekey();
      run_ops(200, 20);
    end
    drain();

    // Refill rotation: with no draws taken, every enabled stream and the system
    // stream fill up, and no other stream gets a block
    pops_on   = 1'b0;
    stream_en = 16'h8421;
    load_rand_key(random_key());
    repeat (4 * NumStreams * 2 + 40) @(posedge clk);
    if (rand_avail[0] !== {1'b1, stream_en} || rand_avail[1] !== {1'b1, stream_en}) begin
      $display("ERROR refill: streams available %b, enabled %b", rand_avail[0], {1'b1, stream_en});
      errors++;
    end
    pops_on = 1'b1;

    // Long run: stream 3 alone against stream 3 with heavy neighbours
    stream_en = 16'hffff;
    neighbour_load = 1'b1;
    run_ops(3000, 10);
    drain();

    if (checked_index < 3000) begin
      $display("FAIL tb_cipher: only %0d indices checked", checked_index);
    end else if (checked_next < 1000 || walker_slots < 200) begin
      $display("FAIL tb_cipher: only %0d next-key indices and %0d walker slots", checked_next,
               walker_slots);
    end else if (checked_draws < 1000) begin
      $display("FAIL tb_cipher: only %0d draws checked", checked_draws);
    end else if (stream3_pops[0] != stream3_pops[1]) begin
      $display("FAIL tb_cipher: stream 3 draws %0d alone, %0d with neighbours", stream3_pops[0],
               stream3_pops[1]);
    end else if (errors != 0) begin
      $display("FAIL tb_cipher: %0d mismatches", errors);
    end else begin
      $display("tb_cipher: %0d indices, %0d next-key indices and %0d draws match OpenSSL",
               checked_index, checked_next, checked_draws);
      $display("PASS tb_cipher");
    end
    $finish;
  end

endmodule
