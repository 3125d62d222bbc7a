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
  localparam int unsigned NumDuts = 3;
  localparam int unsigned DutAlone = 0;  // index traffic, pops streams 3 and 16 only
  localparam int unsigned DutBusy = 1;  // index traffic, pops every stream
  localparam int unsigned DutIdle = 2;  // no index traffic, pops as DutAlone
  localparam int unsigned WatchStream = 3;
  localparam int unsigned SwitchDelay = 13;  // RAND_KEY[3] write to rand_switch_o
  localparam int unsigned RefillShare = 4;  // refill cycles of every 16 during a rekey
  localparam int unsigned DrawsW = $clog2(BlockW / RandW * Cfg.RandFifoBlocks + 1);

  logic clk;
  logic rst_n;
  int unsigned cycle;
  int unsigned errors;

  // STIMULUS SIGNALS
  logic issue_valid;
  cb_op_t issue_op;
  logic refill_slot;
  logic key_load;
  key_t key;
  logic next_load;
  key_t next_key;
  logic rekey_mode;
  logic rand_key_load;
  key_t rand_key;
  logic [NumParts-1:0] stream_en;
  logic [NumDuts-1:0] dut_issue;
  cb_rand_pop_t [NumDuts-1:0] rand_pop;
  cb_pipe_t [NumDuts-1:0] c11;
  logic [NumDuts-1:0][NumStreams-1:0] rand_avail;
  rand_t [NumDuts-1:0][NumStreams-1:0] rand_head;
  logic [NumDuts-1:0][NumParts-1:0] rand_next_avail;
  rand_t [NumDuts-1:0][NumParts-1:0] rand_next;
  logic [NumDuts-1:0][DrawsW-1:0] sys_draws;
  logic [NumDuts-1:0] key_loaded;
  logic [NumDuts-1:0] rand_switch;
  logic [NumDuts-1:0] empty;

  assign dut_issue[DutAlone] = issue_valid;
  assign dut_issue[DutBusy]  = issue_valid;
  assign dut_issue[DutIdle]  = 1'b0;

  for (genvar d = 0; d < NumDuts; d++) begin : gen_dut
    cb_cipher #(
        .Cfg    (Cfg),
        .SliceId(d)
    ) u_dut (
        .clk_i          (clk),
        .rst_ni         (rst_n),
        .issue_valid_i  (dut_issue[d]),
        .issue_op_i     (issue_op),
        .refill_slot_i  (refill_slot),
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
        .rand_next_avail_o(rand_next_avail[d]),
        .rand_next_o    (rand_next[d]),
        .sys_draws_o    (sys_draws[d]),
        .key_loaded_o   (key_loaded[d]),
        .rand_switch_o  (rand_switch[d]),
        .empty_o        (empty[d]),
        .key_busy_o     ()
    );
  end

  initial clk = 1'b0;
  always #1 clk = !clk;

  // REFERENCE STATE
  typedef struct {
    line_addr_t line;
    op_kind_e   kind;
    logic       refill;  // issued in a refill cycle of a rekey
    logic       rekey;
    int unsigned cycle;
  } issued_t;

  key_t current_key;
  key_t current_next_key;
  key_t stream_key;  // key in effect for the streams
  typedef struct {
    key_t        key;
    int unsigned cycle;
  } key_write_t;

  key_write_t writes[$];  // RAND_KEY writes not yet in effect
  bit stream_key_loaded;
  issued_t issued[$];
  longint unsigned counter_model[NumDuts][NumStreams];
  int unsigned word_model[NumDuts][NumStreams];
  int unsigned checked_index;
  int unsigned checked_next;
  int unsigned refill_ops;
  int unsigned checked_draws;
  int unsigned checked_next_draws;
  int unsigned draws_since_switch;
  int unsigned switches;
  int unsigned watch_pops[NumDuts];
  int unsigned first_draws;

  function automatic block_t aes(key_t k, block_t plain);
    bit [127:0] result;
    cb_aes128_encrypt(k, plain, result);
    return result;
  endfunction

  function automatic rand_t expected_draw(int unsigned d, int unsigned stream,
                                         int unsigned ahead = 0);
    block_t plain;
    block_t cipher;
    longint unsigned position;
    position = 4 * counter_model[d][stream] + word_model[d][stream] + ahead;
    plain  = {8'(stream), 8'(d), 48'b0, 64'(position / 4)};
    cipher = aes(stream_key, plain);
    return cipher[RandW*(position%4)+:RandW];
  endfunction

  task automatic consume_draw(int unsigned d, int unsigned stream);
    rand_t expected;
    if (!stream_key_loaded) begin
      $display("ERROR dut %0d stream %0d popped before the first key took effect", d, stream);
      errors++;
      return;
    end
    expected = expected_draw(d, stream);
    if (rand_head[d][stream] !== expected) begin
      $display("ERROR cycle %0d dut %0d stream %0d block %0d word %0d: got %h expected %h", cycle,
               d, stream, counter_model[d][stream], word_model[d][stream], rand_head[d][stream],
               expected);
      errors++;
    end
    if (counter_model[d][stream] == 0 && word_model[d][stream] == 0) first_draws++;
    checked_draws++;
    draws_since_switch++;
    if (word_model[d][stream] == 3) begin
      word_model[d][stream] = 0;
      counter_model[d][stream]++;
    end else begin
      word_model[d][stream]++;
    end
  endtask

  task automatic reset_models();
    for (int d = 0; d < NumDuts; d++) begin
      for (int s = 0; s < NumStreams; s++) begin
        counter_model[d][s] = 0;
        word_model[d][s] = 0;
      end
    end
  endtask

  // INDEX CHECK: every op leaves C11 exactly CipherStages cycles after issue
  always @(posedge clk) begin
    if (rst_n) begin
      for (int d = 0; d < NumDuts; d++) begin
        if (d != DutAlone && c11[d].valid !== (d == DutBusy ? c11[DutAlone].valid : 1'b0)) begin
          $display("ERROR cycle %0d dut %0d op valid %b at C11", cycle, d, c11[d].valid);
          errors++;
        end
      end
      if (c11[DutAlone].valid) begin
        if (issued.size() == 0) begin
          $display("ERROR op at C11 that was never issued");
          errors++;
        end else begin
          issued_t op;
          block_t  cipher;
          op = issued.pop_front();
          if (cycle - op.cycle != CipherStages) begin
            $display("ERROR line %h left C11 %0d cycles after issue", op.line, cycle - op.cycle);
            errors++;
          end
          if (c11[DutAlone].op.line !== op.line) begin
            $display("ERROR op order: line %h expected %h", c11[DutAlone].op.line, op.line);
            errors++;
          end
          // An op of a refill cycle has only its next-key sets
          if (c11[DutAlone].key_sel) begin
            if (!op.refill) begin
              $display("ERROR line %h lost its current-key index outside a refill cycle", op.line);
              errors++;
            end
            refill_ops++;
          end else begin
            cipher = aes(current_key, {86'b0, op.line});
            for (int s = 0; s < NumSkews; s++) begin
              if (c11[DutAlone].idx[s] !== (cipher[SetW*s+:SetW] & SetW'(Cfg.TagSets - 1))) begin
                $display("ERROR line %h skew %0d idx %h expected %h", op.line, s,
                         c11[DutAlone].idx[s], cipher[SetW*s+:SetW]);
                errors++;
              end
            end
            checked_index++;
          end
          if (op.rekey) begin
            cipher = aes(current_next_key, {86'b0, op.line});
            for (int s = 0; s < NumSkews; s++) begin
              if (c11[DutAlone].nidx[s] !== (cipher[SetW*s+:SetW] & SetW'(Cfg.TagSets - 1))) begin
                $display("ERROR line %h skew %0d next-key idx %h expected %h", op.line, s,
                         c11[DutAlone].nidx[s], cipher[SetW*s+:SetW]);
                errors++;
              end
            end
            if (op.kind == OpReloc && c11[DutAlone].op.tie !== cipher[NumSkews*SetW]) begin
              $display("ERROR line %h relocation tie %b expected %b", op.line,
                       c11[DutAlone].op.tie, cipher[NumSkews*SetW]);
              errors++;
            end
            checked_next++;
          end
        end
      end
    end
  end

  // EMPTY CHECK: no op between issue and C11, counted from the issue side
  int unsigned in_flight;
  int unsigned idle_checks;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_flight <= 0;
    end else begin
      if (empty[DutAlone] !== (in_flight == 0) || empty[DutBusy] !== empty[DutAlone] ||
          empty[DutIdle] !== 1'b1) begin
        $display("ERROR cycle %0d empty %b with %0d ops in flight", cycle, empty, in_flight);
        errors++;
      end
      if (in_flight == 0) idle_checks++;
      in_flight <= in_flight + int'(dut_issue[DutAlone]) - int'(c11[DutAlone].valid);
    end
  end

  // DRAW CHECK: each popped draw in stream order, under the key in effect
  always @(posedge clk) begin
    if (rst_n) begin
      for (int d = 0; d < NumDuts; d++) begin
        // The draw after the head, which K takes while the head's pop is on its way
        for (int p = 0; p < NumParts; p++) begin
          if (rand_next_avail[d][p] && !rand_avail[d][p]) begin
            $display("ERROR cycle %0d dut %0d stream %0d has a second draw and no head", cycle, d,
                     p);
            errors++;
          end
          if (rand_next_avail[d][p] && rand_next[d][p] !== expected_draw(d, p, 1)) begin
            $display("ERROR cycle %0d dut %0d stream %0d draw after the head %h expected %h",
                     cycle, d, p, rand_next[d][p], expected_draw(d, p, 1));
            errors++;
          end
          if (rand_next_avail[d][p]) checked_next_draws++;
        end
        if (rand_pop[d].part_pop) consume_draw(d, int'(rand_pop[d].part_pid));
        if (rand_pop[d].sys_pop) consume_draw(d, SysStream);
        if (rand_pop[d].part_pop && rand_pop[d].part_pid == pid_t'(WatchStream)) watch_pops[d]++;
        if (rand_switch[d] !== rand_switch[DutAlone] || key_loaded[d] !== key_loaded[DutAlone]) begin
          $display("ERROR cycle %0d dut %0d key switch differs", cycle, d);
          errors++;
        end
        if ((sys_draws[d] != '0) !== rand_avail[d][SysStream]) begin
          $display("ERROR cycle %0d dut %0d holds %0d system draws, available %b", cycle, d,
                   sys_draws[d], rand_avail[d][SysStream]);
          errors++;
        end
        if (!stream_key_loaded && (rand_avail[d] != '0 || (key_loaded[d] && !rand_switch[d]))) begin
          $display("ERROR cycle %0d dut %0d has a block before the first key load", cycle, d);
          errors++;
        end
      end

      // Refill timing never depends on index traffic or on other streams' draws
      if (rand_avail[DutIdle] !== rand_avail[DutAlone]) begin
        $display("ERROR cycle %0d refill differs with index traffic: %b against %b", cycle,
                 rand_avail[DutAlone], rand_avail[DutIdle]);
        errors++;
      end
      if (rand_avail[DutBusy][WatchStream] !== rand_avail[DutAlone][WatchStream]) begin
        $display("ERROR cycle %0d stream %0d availability differs with neighbour load", cycle,
                 WatchStream);
        errors++;
      end

      // A key takes effect a fixed time after its write unless a later write
      // restarts the expansion. A write in the last cycle before the switch
      // waits for a switch of its own.
      if (rand_switch[DutAlone]) begin
        key_write_t taken;
        bit found;
        found = 1'b0;
        while (writes.size() != 0 && cycle - writes[0].cycle >= SwitchDelay) begin
          taken = writes.pop_front();
          found = 1'b1;
        end
        if (!found || cycle - taken.cycle != SwitchDelay) begin
          $display("ERROR cycle %0d key switch not %0d cycles after its write", cycle,
                   SwitchDelay);
          errors++;
        end
        if (writes.size() != 0 && cycle - writes[0].cycle > 1) begin
          $display("ERROR cycle %0d key switch in spite of a write %0d cycles earlier", cycle,
                   cycle - writes[0].cycle);
          errors++;
        end
        stream_key = taken.key;
        stream_key_loaded = 1'b1;
        draws_since_switch = 0;
        switches++;
        reset_models();
      end
      if (rand_key_load) writes.push_back('{key: rand_key, cycle: cycle});
      if (writes.size() != 0 && cycle - writes[writes.size()-1].cycle > SwitchDelay) begin
        $display("ERROR cycle %0d no key switch after a RAND_KEY write", cycle);
        errors++;
        writes.delete();
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && rand_switch[DutAlone] && (rand_avail != '0 || sys_draws != '0)) begin
      $display("ERROR cycle %0d a block is held at the key switch", cycle);
      errors++;
    end
  end

  // POP DRIVER
  // DutAlone and DutIdle pop the watched stream and the system stream, DutBusy
  // also pops every other stream.
  bit neighbour_load;
  bit pops_on;

  always_comb begin
    rand_pop = '0;
    if (pops_on) begin
      for (int d = 0; d < NumDuts; d++) begin
        if (rand_avail[d][WatchStream]) begin
          rand_pop[d].part_pop = 1'b1;
          rand_pop[d].part_pid = pid_t'(WatchStream);
        end
        if (rand_avail[d][SysStream] && cycle % 3 == 0) rand_pop[d].sys_pop = 1'b1;
      end
      if (neighbour_load) begin
        for (int p = NumParts - 1; p >= 0; p--) begin
          if (p != WatchStream && rand_avail[DutBusy][p] && !rand_pop[DutBusy].part_pop) begin
            rand_pop[DutBusy].part_pop = 1'b1;
            rand_pop[DutBusy].part_pid = pid_t'(p);
          end
        end
        if (rand_avail[DutBusy][SysStream]) rand_pop[DutBusy].sys_pop = 1'b1;
      end
    end
  end

  // REFILL CYCLES: a free-running counter, as the crossbar's
  always_comb refill_slot = (cycle % 16) < RefillShare;

  // OP DRIVER
  // Outside a rekey every op reads. During one, a refill cycle issues only
  // walk-reads, relocations, installs and maintenance by line, and other
  // cycles issue reads.
  bit traffic_on;

  always @(posedge clk) begin
    if (rst_n && dut_issue[DutAlone]) begin
      issued.push_back('{
          line: issue_op.line,
          kind: issue_op.kind,
          refill: rekey_mode && refill_slot,
          rekey: rekey_mode,
          cycle: cycle
      });
    end
  end

  always @(posedge clk) begin
    cb_op_t op;
    op = '0;
    op.line = {$urandom(), $urandom()};
    op.kind = OpRead;
    if (rekey_mode && ((cycle + 1) % 16) < RefillShare) begin
      unique case ($urandom_range(3))
        0: op.kind = OpWalk;
        1: op.kind = OpReloc;
        2: op.kind = OpMaintLine;
        default: op.kind = OpInstall;
      endcase
    end
    issue_valid <= traffic_on && ($urandom_range(99) < 80);
    issue_op <= op;
  end

  task automatic drain();
    traffic_on = 1'b0;
    repeat (CipherStages + 4) @(posedge clk);
    if (issued.size() != 0) begin
      $display("ERROR %0d ops never left C11", issued.size());
      errors++;
      issued.delete();
    end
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

  task automatic write_rand_key(key_t new_key);
    rand_key_load <= 1'b1;
    rand_key <= new_key;
    @(posedge clk);
    rand_key_load <= 1'b0;
  endtask

  task automatic wait_switch();
    int unsigned start;
    start = cycle;
    while (!rand_switch[DutAlone]) begin
      @(posedge clk);
      if (cycle - start > 100) begin
        $display("ERROR no key switch after a RAND_KEY write");
        errors++;
        return;
      end
    end
    @(posedge clk);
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

  task automatic run(int unsigned cycles);
    traffic_on = 1'b1;
    repeat (cycles) @(posedge clk);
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
    // Fall from high after time zero, so that every asynchronous reset sees an
    // edge whatever the random start value of rst_n.
    rst_n = 1'b1;
    #0 rst_n = 1'b0;
    issue_valid = 1'b0;
    issue_op = '0;
    traffic_on = 1'b0;
    key_load = 1'b0;
    key = '0;
    next_load = 1'b0;
    next_key = '0;
    rekey_mode = 1'b0;
    current_next_key = '0;
    rand_key_load = 1'b0;
    rand_key = '0;
    stream_en = 16'b0000_0000_0010_1001;
    neighbour_load = 1'b0;
    pops_on = 1'b1;
    current_key = '0;
    stream_key = '0;
    stream_key_loaded = 1'b0;
    reset_models();
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (12) @(posedge clk);

    // No block before the first load, with index traffic under the zero key
    run(500);
    if (key_loaded[DutAlone] || checked_draws != 0) begin
      $display("ERROR a stream refilled before the first RAND_KEY write");
      errors++;
    end

    // First draws after reset, under the loaded key and from counter zero
    write_rand_key(random_key());
    wait_switch();
    run(200);
    if (first_draws < 2 * NumDuts) begin
      $display("ERROR only %0d first draws after the first load", first_draws);
      errors++;
    end

    // Index keys and RAND_KEY changes under traffic and draws
    for (int round = 0; round < 6; round++) begin
      load_key(random_key());
      neighbour_load = (round % 2) == 1;
      stream_en = 16'($urandom()) | 16'(1 << WatchStream);
      run(150);
      write_rand_key(random_key());
      run(300);
      if (draws_since_switch == 0 || switches < round + 2) begin
        $display("ERROR round %0d: no draws under the new key", round);
        errors++;
      end
    end

    // Two writes inside one expansion: the last one takes effect. Then a
    // write in the cycle before a switch, which expands into the schedule
    // that the switch retires.
    run(50);
    write_rand_key(random_key());
    run(5);
    write_rand_key(random_key());
    run(300);
    write_rand_key(random_key());
    run(SwitchDelay - 2);
    write_rand_key(random_key());
    run(300);

    // Rekeys under traffic: next-key indices, relocation ties, and refill
    // blocks in datapath A during refill cycles, with a RAND_KEY change in one
    for (int round = 0; round < 3; round++) begin
      enter_rekey(random_key());
      neighbour_load = (round % 2) == 0;
      run(400);
      if (round == 1) write_rand_key(random_key());
      run(400);
      leave_rekey();
      run(200);
    end
    drain();

    // Refill rotation: with no draws taken, every enabled stream and the system
    // stream fill up, and no other stream gets a block
    pops_on   = 1'b0;
    stream_en = 16'h8421;
    write_rand_key(random_key());
    wait_switch();
    repeat (4 * NumStreams * 2 + 40) @(posedge clk);
    for (int d = 0; d < NumDuts; d++) begin
      if (rand_avail[d] !== {1'b1, stream_en}) begin
        $display("ERROR refill: dut %0d streams available %b, enabled %b", d, rand_avail[d],
                 {1'b1, stream_en});
        errors++;
      end
    end
    pops_on = 1'b1;

    // Long run: the watched stream alone against the same stream with heavy
    // neighbours and against no index traffic
    stream_en = 16'hffff;
    neighbour_load = 1'b1;
    run(3000);
    drain();

    if (checked_index < 3000) begin
      $display("FAIL tb_cipher: only %0d indices checked", checked_index);
    end else if (checked_next < 1000 || refill_ops < 50) begin
      $display("FAIL tb_cipher: only %0d next-key indices and %0d refill-cycle ops", checked_next,
               refill_ops);
    end else if (checked_draws < 1000 || switches < 10) begin
      $display("FAIL tb_cipher: only %0d draws checked over %0d key switches", checked_draws,
               switches);
    end else if (checked_next_draws < 1000) begin
      $display("FAIL tb_cipher: only %0d draws after the head checked", checked_next_draws);
    end else if (watch_pops[DutAlone] != watch_pops[DutBusy] ||
                 watch_pops[DutAlone] != watch_pops[DutIdle]) begin
      $display("FAIL tb_cipher: stream %0d draws %0d alone, %0d with neighbours, %0d idle",
               WatchStream, watch_pops[DutAlone], watch_pops[DutBusy], watch_pops[DutIdle]);
    end else if (idle_checks < 100) begin
      $display("FAIL tb_cipher: the empty front was checked in only %0d cycles", idle_checks);
    end else if (errors != 0) begin
      $display("FAIL tb_cipher: %0d mismatches", errors);
    end else begin
      $display("tb_cipher: %0d indices, %0d next-key indices and %0d draws over %0d key switches",
               checked_index, checked_next, checked_draws, switches);
      $display("tb_cipher: %0d draws after the head", checked_next_draws);
      $display("PASS tb_cipher");
    end
    $finish;
  end

endmodule
