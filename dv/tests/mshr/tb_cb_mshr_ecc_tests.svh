// Check-bit cases of the MSHR line buffers and the writeback buffer, included inside the
// testbench module.

localparam int unsigned WordW = DataW / WordsPerLine;
localparam int unsigned WordCodeW = WordW + secded_check_width(WordW);

typedef enum int {
  BufFill,
  BufWrite,
  BufVictim
} buffer_e;

// Flips one stored bit of a buffered line, by hierarchy, as the RAM model's
// error injection does: word w, bit b is bit w * WordCodeW + b of the entry.
task automatic flip_buffer(buffer_e buffer, mshr_id_t mshr, int unsigned bit_index);
  unique case (buffer)
    BufFill: u_dut.u_buf.u_fill_ram.g_model.memory_q[mshr][bit_index] ^= 1'b1;
    BufWrite: u_dut.u_buf.u_wbuf_ram.g_model.memory_q[mshr][bit_index] ^= 1'b1;
    default: u_dut.u_buf.u_victim_ram.g_model.memory_q[mshr][bit_index] ^= 1'b1;
  endcase
endtask

function automatic bit error_logged(err_kind_e kind, logic [31:0] where);
  foreach (errs[i]) if (errs[i].kind == kind && errs[i].where == where) return 1'b1;
  return 1'b0;
endfunction

task automatic expect_ecc_counts(int unsigned corrs, int unsigned uncorrs, string what);
  if (ecc_corrs != corrs || ecc_uncorrs != uncorrs) begin
    fail($sformatf("%s: %0d corrected and %0d uncorrectable events, expected %0d and %0d", what,
                   ecc_corrs, ecc_uncorrs, corrs, uncorrs));
  end
endtask

// FILL BUFFER: A CORRECTED ANSWER AND A POISONED INSTALL
task automatic test_ecc_fill();
  int r1;
  int r2;
  k_result_t result;
  k_result_t merged;
  k_result_t inst;
  line_addr_t line;
  line_t expected;
  int unsigned corrs;
  int unsigned uncorrs;
  test_name = "ecc_fill";
  $display("TEST %0d %s", cycle, test_name);
  line = 42'h1700;
  expected = pattern(line);
  auto_install = 1'b0;
  alloc_line = 16'h0033;
  send_read(4'd2, line, r1);
  expect_act(r1, ActAlloc, result);
  expect_read(r1, RespOkay, expected);
  repeat (4) @(negedge clk);
  corrs = ecc_corrs;
  uncorrs = ecc_uncorrs;
  errs.delete();

  flip_buffer(BufFill, result.mshr, 2 * WordCodeW + 9);
  send_read(4'd2, line, r2);
  expect_act(r2, ActMerge, merged);
  expect_read(r2, RespOkay, expected);
  expect_ecc_counts(corrs + 1, uncorrs, "single-bit fill word under a merged read");

  flip_buffer(BufFill, result.mshr, 5 * WordCodeW + 3);
  flip_buffer(BufFill, result.mshr, 5 * WordCodeW + 40);
  auto_install = 1'b1;
  wait_install(result.mshr, inst);
  repeat (2) @(negedge clk);
  if (inst.act != ActInstall) fail("a damaged fill still installs");
  if (inst.poison != 8'h20) fail($sformatf("install poisons words %h, expected 20", inst.poison));
  for (int w = 0; w < int'(WordsPerLine); w++) begin
    if (w != 5 && inst.wdata[w*WordW+:WordW] != expected[w*WordW+:WordW])
      fail($sformatf("install word %0d not corrected", w));
  end
  expect_ecc_counts(corrs + 2, uncorrs + 1, "install of the damaged fill");
  if (!error_logged(ErrData, 32'h0033)) fail("poisoned install logged as DATA with its line");
  settle();

  line = 42'h1740;
  auto_install = 1'b0;
  alloc_line = 16'h0035;
  send_read(4'd2, line, r1);
  expect_act(r1, ActAlloc, result);
  expect_read(r1, RespOkay, pattern(line));
  repeat (4) @(negedge clk);
  errs.delete();
  flip_buffer(BufFill, result.mshr, WordCodeW + 1);
  flip_buffer(BufFill, result.mshr, WordCodeW + 66);
  send_read(4'd2, line, r2);
  expect_act(r2, ActMerge, merged);
  expect_read(r2, RespSlvErr, '0);
  expect_ecc_counts(corrs + 2, uncorrs + 2, "double-bit fill word under a merged read");
  @(negedge clk);  // the error event leaves through a register
  if (!error_logged(ErrData, 32'h0035)) fail("damaged answer logged as DATA with its line");
  auto_install = 1'b1;
  wait_install(result.mshr, inst);
  if (inst.poison != 8'h02) fail($sformatf("install poisons words %h, expected 02", inst.poison));
  settle();
endtask

// WRITE BUFFER: A DAMAGED WORD STAYS POISONED UNDER A PARTIAL MERGE
task automatic test_ecc_merge();
  int s;
  int w;
  int unsigned at;
  k_result_t result;
  k_result_t merged;
  k_result_t inst;
  line_addr_t line;
  int unsigned uncorrs;
  test_name = "ecc_merge";
  $display("TEST %0d %s", cycle, test_name);
  line = 42'h1780;
  auto_install = 1'b0;
  alloc_line = 16'h0036;
  uncorrs = ecc_uncorrs;
  send_write(OpStash, 4'd2, line, LowWord, data_of(11), s);
  expect_act(s, ActAlloc, result);
  repeat (2) @(negedge clk);
  flip_buffer(BufWrite, result.mshr, 6);
  flip_buffer(BufWrite, result.mshr, 50);
  send_write(OpWrite, 4'd2, line, 64'h0f, data_of(12), w);
  expect_act(w, ActMerge, merged);
  auto_install = 1'b1;
  wait_install(result.mshr, inst);
  if (inst.poison != 8'h01) fail($sformatf("install poisons words %h, expected 01", inst.poison));
  expect_write(s, RespOkay, at);
  expect_write(w, RespSlvErr, at);
  if (ecc_uncorrs != uncorrs + 1) fail("install of a poisoned word counted once");
  settle();
endtask

// WRITE-AROUND AND VICTIM ON THEIR WAY TO MEMORY
task automatic test_ecc_memory();
  int w;
  int r;
  int unsigned at;
  k_result_t result;
  k_result_t inst;
  line_addr_t line;
  line_addr_t vline;
  int unsigned corrs;
  int unsigned uncorrs;
  test_name = "ecc_memory";
  $display("TEST %0d %s", cycle, test_name);
  line = 42'h1800;
  corrs = ecc_corrs;
  uncorrs = ecc_uncorrs;
  errs.delete();

  wr_block = 1'b1;
  send_write(OpWrite, 4'd2, line, LowWord, data_of(7), w);
  wait_k(w, result);
  repeat (6) @(negedge clk);
  flip_buffer(BufWrite, result.mshr, 4);
  flip_buffer(BufWrite, result.mshr, 11);
  wr_block = 1'b0;
  expect_write(w, RespSlvErr, at);
  expect_ecc_counts(corrs, uncorrs + 1, "damaged write-around");
  if (!error_logged(ErrPoisonWb, line[31:0])) fail("damaged write-around logged as POISON_WB");
  settle();

  vline = 42'h1880;
  line = 42'h1900;
  alloc_victim = 1'b1;
  alloc_line = 16'h0034;
  victim_plan[16'h0034] = '{vline, 1'b1, data_of(9)};
  wr_block = 1'b1;
  send_read(4'd2, line, r);
  expect_act(r, ActAlloc, result);
  alloc_victim = 1'b0;
  expect_read(r, RespOkay, pattern(line));
  wait_install(result.mshr, inst);
  repeat (4) @(negedge clk);
  flip_buffer(BufVictim, result.mshr, 6 * WordCodeW + 21);
  wr_block = 1'b0;
  repeat (4) @(negedge clk);
  if (last_wr.line != vline || last_wr.data != data_of(9)) fail("victim word corrected on its way");
  expect_ecc_counts(corrs + 1, uncorrs + 1, "victim with a single-bit error");
  settle();
endtask

// WRITEBACK BUFFER: DAMAGED VICTIMS WAITING FOR MEMORY
// Each victim is damaged through the RAM model while its line is offered and
// memory holds the write back, so the offer must pick up the flip.
typedef logic [WordsPerLine*WordCodeW-1:0] wb_code_t;

task automatic test_ecc_wb();
  line_addr_t victim_line[];
  line_t expected;
  int unsigned corrs;
  int unsigned uncorrs;
  test_name = "ecc_wb";
  $display("TEST %0d %s", cycle, test_name);
  victim_line = new[1];
  corrs = ecc_corrs;
  uncorrs = ecc_uncorrs;

  // one flipped bit
  victim_line[0] = 42'h1b80;
  park_sae_victims(42'h1b00, victim_line, 40);
  errs.delete();
  u_dut.u_wb.u_ram.g_model.inject_error(sae_wb, wb_code_t'(1) << (3 * WordCodeW + 17));
  repeat (3) @(negedge clk);
  wr_block = 1'b0;
  repeat (4) @(negedge clk);
  if (last_wr.line != victim_line[0] || last_wr.data != data_of(40))
    fail("single-bit victim word not corrected on its way to memory");
  expect_ecc_counts(corrs + 1, uncorrs, "victim with a single-bit error");
  if (errs.size() != 0) fail("corrected victim word logged");
  settle();

  // two flipped bits in one word, one in another
  victim_line[0] = 42'h1c80;
  park_sae_victims(42'h1c00, victim_line, 50);
  errs.delete();
  u_dut.u_wb.u_ram.g_model.inject_error(sae_wb, (wb_code_t'(3) << (6 * WordCodeW + 30)) |
                                        (wb_code_t'(1) << (WordCodeW + 70)));
  repeat (3) @(negedge clk);
  wr_block = 1'b0;
  repeat (4) @(negedge clk);
  if (last_wr.line != victim_line[0] || last_wr.strb != AllBytes)
    fail("victim with an uncorrectable word not written back in full");
  expected = data_of(50);
  for (int w = 0; w < int'(WordsPerLine); w++) begin
    if (w != 6 && last_wr.data[w*WordW+:WordW] != expected[w*WordW+:WordW])
      fail($sformatf("victim word %0d damaged beside the uncorrectable one", w));
  end
  expect_ecc_counts(corrs + 2, uncorrs + 1, "victim with an uncorrectable word");
  if (errs.size() != 1 || !error_logged(ErrPoisonWb, victim_line[0][31:0]))
    fail("uncorrectable victim word logged once as POISON_WB with its line");
  settle();

  // a flipped bit in every parked victim, most of them behind the one offered
  victim_line = new[Cfg.NumWb];
  foreach (victim_line[n]) victim_line[n] = 42'h1d80 + 42'(n);
  park_sae_victims(42'h1d00, victim_line, 60);
  errs.delete();
  foreach (sae_wbs[n]) begin
    u_dut.u_wb.u_ram.g_model.inject_error(sae_wbs[n], wb_code_t'(1) << (n * WordCodeW + 5 * n));
    @(negedge clk);
  end
  wr_block = 1'b0;
  settle();
  foreach (victim_line[n]) begin
    if (mem_value(victim_line[n]) != data_of(60 + n))
      fail($sformatf("parked victim %0d not corrected on its way to memory", n));
  end
  expect_ecc_counts(corrs + 2 + Cfg.NumWb, uncorrs + 1, "parked victims with single-bit errors");
  if (errs.size() != 0) fail("corrected parked victims logged");
endtask
