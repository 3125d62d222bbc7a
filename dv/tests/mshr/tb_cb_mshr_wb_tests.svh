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
