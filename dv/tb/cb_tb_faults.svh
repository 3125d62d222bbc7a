// PARTITION CONFIGURATION MODEL
import "DPI-C" function void cbm_part_reset(input int mshrs);
import "DPI-C" function int cbm_part_write(
  input int pid,
  input int offset,
  input int unsigned value,
  input longint now
);
import "DPI-C" function int unsigned cbm_part_read(
  input int pid,
  input int offset
);
import "DPI-C" function longint cbm_bucket_bound(
  input int pid,
  input int dir,
  input longint now
);

class cb_fault_tests extends cb_burst_tests;
  localparam int unsigned IrqMemErr = 4;
  localparam int unsigned KindMemRead = 4;
  localparam int unsigned KindMemWrite = 5;
  localparam int unsigned DirRead = 0;
  localparam int unsigned DirWrite = 1;

  // A transaction issued just before a TOKENS write can reach its memory port
  // a few cycles after the APB access, so each slice's count starts this many
  // cycles late while its bound still runs from the access
  localparam int unsigned TokenLag = 3;

  // token monitor, read by a forked loop
  bit     phase_open;
  longint phase_start;
  longint phase_count[NumSlices][2];
  longint phase_peak[2];
  longint bound_at_peak[2];
  int     phases;
  bit [41:0] token_lines[$];

  function new(cb_env env);
    super.new(env);
  endfunction

  task read_mshrs(output int mshrs);
    logic [31:0] hw;
    env.reg_read(RegHwConfig, hw);
    mshrs = int'(hw[15:8]);
    if (mshrs != int'(env.cfg.NumMshr)) begin
      fail($sformatf("HW_CONFIG.MSHRS %0d in a build of %0d", mshrs, env.cfg.NumMshr));
    end
  endtask

  // PART_CFG write checked against the model
  task part_write(int pid, logic [11:0] offset, logic [31:0] value, output bit accepted,
                  output longint written_at);
    logic [31:0] rdata;
    bit          slverr;
    bit          expected;
    env.apb_access(1, part_cfg_addr(pid, offset), value, 4'hF, rdata, slverr);
    written_at = env.now;
    expected = cbm_part_write(pid, int'(offset), value, env.now) != 0;
    accepted = !slverr;
    if (accepted != expected) begin
      fail($sformatf("PART_CFG[%0d] write 0x%08h to offset 0x%02h %s, the model %s it", pid, value,
                     offset, accepted ? "accepted" : "refused", expected ? "accepts" : "refuses"));
    end
  endtask

  task part_read_check(int pid, logic [11:0] offset);
    logic [31:0] rdata;
    env.reg_read(part_cfg_addr(pid, offset), rdata);
    if (rdata != cbm_part_read(pid, int'(offset))) begin
      fail($sformatf("PART_CFG[%0d] offset 0x%02h reads 0x%08h, model 0x%08h", pid, offset, rdata,
                     cbm_part_read(pid, int'(offset))));
    end
  endtask

  task mshr_write(int pid, int min, int max, output bit accepted);
    longint written_at;
    part_write(pid, PartMshr, {9'd0, 7'(max), 9'd0, 7'(min)}, accepted, written_at);
    part_read_check(pid, PartMshr);
  endtask

  // Misses of partition 0 in one slice, which the free MSHRs must serve
  task misses_answered(ref bit [41:0] cursor, input int count, input string when, output bit ok);
    cb_burst reads[$];
    for (int i = 0; i < count; i++) begin
      reads.push_back(env.new_read(0, {env.line_in_slice(1, cursor), 6'd0}, 0, 0, 6, BurstIncr, i));
      env.send(reads[i]);
    end
    ok = 1;
    foreach (reads[i]) begin
      env.wait_done(reads[i], 4000);
      if (!reads[i].done) ok = 0;
    end
    if (!ok) begin
      fail($sformatf("partition 0 miss not answered %s", when));
      // abandon the stuck reads so the run ends now
      env.reset_dut();
    end
  endtask

  // MSHR MINIMUMS
  task d_mshr_min_sum();
    bit [41:0] cursor = 42'h0a0_0000;
    int        mshrs;
    bit        accepted;
    bit        ok;
    env.bring_up();
    read_mshrs(mshrs);
    cbm_part_reset(mshrs);
    env.reg_write(part_cfg_addr(0, PartClustersLo), 32'h1);
    env.part_clusters[0] = 64'h1;
    cbm_cnt_owns(0, 1);
    cbm_alloc_owns(0, 64'h1);

    // every MSHR reserved for an idle partition
    mshr_write(1, mshrs, mshrs, accepted);
    if (accepted) fail($sformatf("MSHR_MIN %0d accepted, reserving all %0d MSHRs", mshrs, mshrs));
    misses_answered(cursor, 1, "after the refused reservation", ok);
    if (!ok) return;

    // one MSHR left unreserved
    mshr_write(1, mshrs - 1, mshrs - 1, accepted);
    if (!accepted) fail($sformatf("MSHR_MIN %0d refused with %0d MSHRs", mshrs - 1, mshrs));
    misses_answered(cursor, 4, "with one MSHR unreserved", ok);
    if (!ok) return;

    // the sum over several partitions
    mshr_write(1, mshrs - 2, mshrs, accepted);
    mshr_write(2, 1, 1, accepted);
    mshr_write(3, 1, mshrs, accepted);
    mshr_write(3, 0, 0, accepted);
    mshr_write(4, 2, 1, accepted);
    mshr_write(4, 0, mshrs + 1, accepted);
    misses_answered(cursor, 4, "with the minimums of three partitions summing to MSHRS - 1", ok);
    if (!ok) return;

    // a freed minimum can be taken by another partition
    mshr_write(2, 0, mshrs, accepted);
    mshr_write(3, 1, mshrs, accepted);
    mshr_write(3, 2, mshrs, accepted);
    misses_answered(cursor, 2, "after the minimums moved", ok);
  endtask

  // TWO MEMORY ERRORS IN ONE CYCLE
  // A read-through and a write-around of partition 5 in the same slice are
  // answered SLVERR on R and DECERR on B in one cycle, in every slice
  task d_mem_err_pair();
    bit [41:0]   cursor = 42'h0b0_0000;
    logic [31:0] count_before;
    logic [31:0] count_after;
    logic [31:0] info;
    logic [31:0] where;
    logic [31:0] status;
    env.bring_up();
    env.reg_write(RegIrqEnable, 32'(1) << IrqMemErr);

    for (int slice = 0; slice < NumSlices; slice++) begin
      bit [41:0] read_line = env.line_in_slice(slice, cursor);
      bit [41:0] write_line = env.line_in_slice(slice, cursor);
      cb_burst   rd = env.new_read(0, {read_line, 6'd0}, 5, 0, 6, BurstIncr, 1);
      cb_burst   wr = env.new_write(0, {write_line, 6'd0}, 5, 0, 6, BurstIncr, 2);
      longint    logged_line;

      // clear log and status
      env.reg_write(RegErrInfo, 32'h1);
      env.reg_write(RegIrqStatus, 32'h3F);
      env.tick(4);
      if (env.sys.irq) fail($sformatf("irq_o high with IRQ_STATUS cleared, slice %0d", slice));
      env.reg_read(RegMemErrCount, count_before);

      env.mem[slice].pair_r_resp = RespSlvErr;
      env.mem[slice].pair_b_resp = RespDecErr;
      env.mem[slice].pair_armed = 1;
      env.send(rd);
      env.send(wr);
      env.wait_done(rd, 4000);
      env.wait_done(wr, 4000);
      if (env.mem[slice].pair_armed) begin
        env.mem[slice].pair_armed = 0;
        fail($sformatf("slice %0d never held a read and a write to answer together", slice));
        return;
      end
      if (rd.resp_seen != RespSlvErr) begin
        fail($sformatf("read-through answered %0d after SLVERR from memory %0d", rd.resp_seen, slice));
      end
      if (wr.resp_seen != RespDecErr) begin
        fail($sformatf("write-around answered %0d after DECERR from memory %0d", wr.resp_seen, slice));
      end

      // counters lag their events by up to three cycles
      env.tick(8);
      env.reg_read(RegMemErrCount, count_after);
      if (count_after - count_before != 2) begin
        fail($sformatf("MEM_ERR_COUNT rose by %0d for an R and a B error of slice %0d in cycle %0d, 2 expected",
                       count_after - count_before, slice, env.mem[slice].pair_cycle));
      end
      env.reg_read(RegIrqStatus, status);
      if (!status[IrqMemErr]) fail($sformatf("IRQ_STATUS.MEM_ERR clear after memory errors of slice %0d", slice));
      if (!env.sys.irq) fail($sformatf("irq_o low with IRQ_STATUS.MEM_ERR enabled, slice %0d", slice));

      // the slice logs one of its two reports
      env.reg_read(RegErrInfo, info);
      env.reg_read(RegErrInfo + 12'h4, where);
      logged_line = info[7:4] == KindMemRead ? longint'(read_line) : longint'(write_line);
      if (!info[0] || !(info[7:4] inside {KindMemRead, KindMemWrite}) || info[9:8] != 2'(slice)) begin
        fail($sformatf("ERR_INFO 0x%08h after memory errors of slice %0d, a MEM_READ or MEM_WRITE entry of that slice expected",
                       info, slice));
      end else if (info[1]) begin
        fail($sformatf("ERR_INFO.OVERFLOW set by the second report of slice %0d in one cycle", slice));
      end else if (where != logged_line[31:0]) begin
        fail($sformatf("ERR_WHERE 0x%08h for kind %0d, line 0x%011h expected", where, info[7:4],
                       logged_line));
      end
    end
    figure = $sformatf("MEM_ERR_COUNT %0d after an R and a B error in one cycle of each slice", count_after);
  endtask

  // TOKEN BUCKETS RESTARTED UNDER TRAFFIC
  // Partition 5 owns no cluster, so every memory transaction on the ports
  // is one of its read-throughs or write-arounds
  task token_monitor();
    longint reads_last[NumSlices];
    longint writes_last[NumSlices];
    string  kind[2] = '{"reads", "writes"};
    foreach (reads_last[s]) begin
      reads_last[s] = env.mem[s].reads_seen;
      writes_last[s] = env.mem[s].writes_seen;
    end
    while (background) begin
      env.tick();
      for (int s = 0; s < NumSlices; s++) begin
        longint seen[2];
        seen[DirRead] = env.mem[s].reads_seen - reads_last[s];
        seen[DirWrite] = env.mem[s].writes_seen - writes_last[s];
        reads_last[s] = env.mem[s].reads_seen;
        writes_last[s] = env.mem[s].writes_seen;
        if (!phase_open || env.now <= phase_start + TokenLag) continue;
        for (int dir = 0; dir < 2; dir++) begin
          longint bound = cbm_bucket_bound(5, dir, env.now);
          phase_count[s][dir] += seen[dir];
          if (bound >= 0 && phase_count[s][dir] > bound) begin
            fail($sformatf("slice %0d: %0d memory %s of partition 5 in the %0d cycles after its TOKENS write, an empty bucket allows %0d",
                           s, phase_count[s][dir], kind[dir],
                           env.now - phase_start, bound));
            phase_open = 0;
          end
          if (phase_count[s][dir] > phase_peak[dir]) begin
            phase_peak[dir] = phase_count[s][dir];
            bound_at_peak[dir] = bound;
          end
        end
      end
    end
  endtask

  task token_traffic(int port);
    while (background) begin
      if (env.up[port].outstanding < int'(env.cfg.RobEntries)) begin
        bit [47:0] addr = {token_lines[$urandom_range(token_lines.size() - 1)], 6'd0};
        int        id = $urandom_range(15);
        if ($urandom_range(99) < 30) env.send(env.new_write(port, addr, 5, 0, 6, BurstIncr, id));
        else env.send(env.new_read(port, addr, 5, 0, 6, BurstIncr, id));
      end
      env.tick();
    end
  endtask

  task d_tokens_restart(int rounds);
    bit [41:0] cursor = 42'h0c0_0000;
    int        mshrs;
    bit        accepted;
    longint    written_at;
    env.bring_up();
    read_mshrs(mshrs);
    cbm_part_reset(mshrs);
    foreach (env.mem[s]) begin
      env.mem[s].latency = 5;
      env.mem[s].latency_jitter = 19;
    end
    for (int i = 0; i < 512; i++) token_lines.push_back(cursor + 42'(i));

    background = 1;
    fork
      token_traffic(0);
      token_traffic(1);
      token_monitor();
    join_none
    env.tick(200);

    for (int round = 0; round < rounds && failure == ""; round++) begin
      int rd_tokens = $urandom_range(20, 59);
      int wr_tokens = $urandom_range(20, 219);
      part_write(5, PartTokens, {7'd0, 9'(wr_tokens), 7'd0, 9'(rd_tokens)}, accepted, phase_start);
      foreach (phase_count[s, dir]) phase_count[s][dir] = 0;
      phase_open = 1;
      phases++;
      part_read_check(5, PartTokens);
      env.tick($urandom_range(20, 80));
      phase_open = 0;
      if ($test$plusargs("TOKEN_PHASES")) begin
        $display("INFO: phase %0d RD_TOKENS %0d WR_TOKENS %0d over %0d cycles: reads %0d %0d %0d %0d of %0d, writes %0d %0d %0d %0d of %0d",
                 round, rd_tokens, wr_tokens, env.now - phase_start, phase_count[0][DirRead],
                 phase_count[1][DirRead], phase_count[2][DirRead], phase_count[3][DirRead],
                 cbm_bucket_bound(5, DirRead, env.now), phase_count[0][DirWrite],
                 phase_count[1][DirWrite], phase_count[2][DirWrite], phase_count[3][DirWrite],
                 cbm_bucket_bound(5, DirWrite, env.now));
      end
      part_write(5, PartTokens, 32'h0, accepted, written_at);
      part_read_check(5, PartTokens);
      env.tick($urandom_range(30, 90));
    end
    background = 0;
    env.wait_idle();
    figure = $sformatf("%0d rate phases, most reads of one slice in a phase %0d (bound then %0d), most writes %0d (bound then %0d)",
                       phases, phase_peak[DirRead], bound_at_peak[DirRead], phase_peak[DirWrite],
                       bound_at_peak[DirWrite]);
  endtask

  // DISPATCH
  virtual task run(string name);
    case (name)
      "d_mshr_min_sum": d_mshr_min_sum();
      "d_mem_err_pair": d_mem_err_pair();
      "d_tokens_restart": d_tokens_restart(32);
      default: super.run(name);
    endcase
  endtask
endclass
