// EIGHT DIRTY LINES OF ONE PARTITION
task automatic fill_partition(pid_t pid, output line_idx_t filled[8]);
  for (int i = 0; i < 8; i++) begin
    alloc_free(pid, mshr_id_t'(i), filled[i]);
    addr_of[filled[i]] = line_addr_t'({$urandom(), $urandom()});
    install(pid, mshr_id_t'(i), filled[i], addr_of[filled[i]], loc_of(next_loc), 1'b1,
            random_line(), 1'b1);
    next_loc++;
  end
  drain();
endtask

// PENDING WRITE RETIRES IN AN IDLE CYCLE
// A D3 write beside a D1 read of the same bank parks in the pending entry,
// which must retire in the next advancing cycle without a read. A second
// write-and-read pair after a few idle cycles then finds the entry empty, so
// the bank never holds the slice.
task automatic test_pending_retires(line_idx_t lines_in_bank[4]);
  int unsigned holds_before;
  holds_before = hold_cycles;
  write_hit(lines_in_bank[0], strb_t'(64'hFF00), random_line());
  idle(1);
  read_hit(lines_in_bank[1], lines[lines_in_bank[1]].loc);
  idle(4);
  write_hit(lines_in_bank[2], strb_t'(64'hFF00), random_line());
  idle(1);
  read_hit(lines_in_bank[3], lines[lines_in_bank[3]].loc);
  drain();
  if (hold_cycles != holds_before) begin
    fail($sformatf("%0d hold cycles with the pending write retired", hold_cycles - holds_before));
  end
endtask

// INVALIDATION ANSWER BEHIND A VICTIM WITHOUT ONE
// A reserved line that was never installed has no tag, so its victim sends
// no invalidation. Placed between two live victims whose answers come late,
// it reaches the head of the queue in the cycle the second answer arrives,
// and that answer must still go to the second victim.
task automatic test_answer_skips_head(pid_t pid, line_idx_t first, line_idx_t reserved,
                                      line_idx_t second);
  alloc_victim(pid, 6'd1, reserved);
  drain();
  tinv_latency_plan = '{3, 1};
  alloc_victim(pid, 6'd2, first);
  alloc_victim(pid, 6'd3, reserved);
  alloc_victim(pid, 6'd4, second);
  drain();
  if (tinv_latency_plan.size() != 0) fail("invalidation latencies left unused");

  // The older reservation of the twice-drawn line is dropped at its install.
  addr_of[reserved] = line_addr_t'({$urandom(), $urandom()});
  install(pid, 6'd1, reserved, addr_of[reserved], loc_of(next_loc), 1'b0, random_line(), 1'b0);
  install(pid, 6'd3, reserved, addr_of[reserved], loc_of(next_loc), 1'b0, random_line(), 1'b1);
  next_loc++;
  addr_of[first] = line_addr_t'({$urandom(), $urandom()});
  install(pid, 6'd2, first, addr_of[first], loc_of(next_loc), 1'b0, random_line(), 1'b1);
  next_loc++;
  addr_of[second] = line_addr_t'({$urandom(), $urandom()});
  install(pid, 6'd4, second, addr_of[second], loc_of(next_loc), 1'b0, random_line(), 1'b1);
  next_loc++;
  drain();
endtask
