// TWO SAE VICTIMS IN THE WRITEBACK BUFFER AT ONCE
// The first B is held, so the second victim takes another entry, and each
// write must carry its own writeback ID.
task automatic test_sae_pair();
  int r;
  k_result_t result;
  k_result_t inst;
  line_addr_t victim_line[2];
  mem_txn_t victim_write[2];
  test_name = "sae_pair";
  $display("TEST %0d %s", cycle, test_name);
  victim_line = '{42'h1580, 42'h1581};
  foreach (victim_line[n]) held_b_lines.push_back(victim_line[n]);
  sae_dirty = 1'b1;
  foreach (victim_line[n]) begin
    sae_line = victim_line[n];
    sae_data = data_of(13 + n);
    sae_next = 1'b1;
    send_read(4'd1, 42'h1500 + 42'(n), r);
    expect_act(r, ActAlloc, result);
    expect_read(r, RespOkay, pattern(42'h1500 + 42'(n)));
    wait_install(result.mshr, inst);
    repeat (10) @(negedge clk);
    if (last_wr.line != victim_line[n] || last_wr.data != data_of(13 + n)) begin
      fail("SAE victim of the pair not written back");
    end
    victim_write[n] = last_wr;
  end

  foreach (victim_write[n]) begin
    if (victim_write[n].id < MemIdWbBase || victim_write[n].id >= MemIdWbBase + MemIdW'(Cfg.NumWb))
      fail($sformatf("SAE victim written with ID %0d, outside the writeback IDs", victim_write[n].id));
  end
  if (victim_write[0].id == victim_write[1].id) fail("two writebacks in flight share an ID");

  // Each B must retire its own entry, after which both lines read back from memory.
  held_b_lines.delete();
  repeat (MemLatency + 10) @(negedge clk);
  foreach (victim_line[n]) begin
    send_read(4'd1, victim_line[n], r);
    expect_act(r, ActAlloc, result);
    expect_read(r, RespOkay, data_of(13 + n));
  end
  sae_dirty = 1'b0;
  settle();
endtask

// Writeback entries of the SAE victims, and the cycles of writeback-buffer writes
wb_id_t sae_wb;
wb_id_t sae_wbs[$];
int unsigned wb_write_cycles[$];

always @(posedge clk) begin
  if (rst_n && victim.valid && victim.kind == VictimSae) begin
    sae_wb <= victim.wb;
    sae_wbs.push_back(victim.wb);
  end
  if (rst_n && mem_wr.valid && mem_wr_ready && mem_wr.id >= MemIdWbBase) begin
    wb_write_cycles.push_back(cycle);
  end
end

// Runs SAE installs that park dirty victims in the writeback buffer while
// memory writes are blocked. The caller clears wr_block.
task automatic park_sae_victims(line_addr_t first_miss, line_addr_t victim_line[], int seed);
  int r;
  k_result_t result;
  k_result_t inst;
  wr_block = 1'b1;
  sae_dirty = 1'b1;
  sae_wbs.delete();
  foreach (victim_line[n]) begin
    sae_line = victim_line[n];
    sae_data = data_of(seed + n);
    sae_next = 1'b1;
    send_read(4'd1, first_miss + 42'(n), r);
    expect_act(r, ActAlloc, result);
    expect_read(r, RespOkay, pattern(first_miss + 42'(n)));
    wait_install(result.mshr, inst);
    repeat (DLatency + 2) @(negedge clk);
  end
  sae_dirty = 1'b0;
  if (!mem_wr.valid || mem_wr.id < MemIdWbBase) fail("parked victim not offered to memory");
endtask

// BACK-TO-BACK WRITEBACKS
// Victims that wait together leave at one per cycle once memory takes them.
task automatic test_wb_rate();
  line_addr_t victim_line[];
  test_name = "wb_rate";
  $display("TEST %0d %s", cycle, test_name);
  victim_line = new[Cfg.NumWb];
  foreach (victim_line[n]) victim_line[n] = 42'h1a80 + 42'(n);
  park_sae_victims(42'h1a00, victim_line, 30);
  wb_write_cycles.delete();
  wr_block = 1'b0;
  repeat (Cfg.NumWb + 4) @(negedge clk);
  if (wb_write_cycles.size() != Cfg.NumWb) begin
    fail($sformatf("%0d of %0d parked victims written", wb_write_cycles.size(), Cfg.NumWb));
  end
  for (int n = 1; n < wb_write_cycles.size(); n++) begin
    if (wb_write_cycles[n] != wb_write_cycles[n-1] + 1) fail("parked victims not sent back to back");
  end
  settle();
  foreach (victim_line[n]) begin
    if (mem_value(victim_line[n]) != data_of(30 + n)) fail("parked victim lost in memory");
  end
endtask
