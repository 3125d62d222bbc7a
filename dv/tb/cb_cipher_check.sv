// Checks every index and random block of cb_cipher against OpenSSL.
module cb_cipher_check
  import cb_pkg::*;
  import cb_tb_pkg::*;
#(
    parameter cb_cfg_t     Cfg     = CbCfgFull,
    parameter int unsigned SliceId = 0
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input cb_pipe_t                     c11_o,
    input logic                         key_load_i,
    input key_t                         key_i,
    input logic                         next_load_i,
    input key_t                         next_key_i,
    input logic                         rekey_mode_i,
    input logic                         rand_key_load_i,
    input key_t                         rand_key_i,
    input cb_rand_pop_t                 rand_pop_i,
    input logic        [NumStreams-1:0] rand_avail_o,
    input rand_t       [NumStreams-1:0] rand_head_o
);

  localparam int unsigned SetMask = Cfg.TagSets - 1;
  localparam int unsigned KeyGraceCycles = CipherStages + 4;

  key_t        current_key;
  key_t        previous_key;
  key_t        next_key;
  key_t        rand_key;
  key_t        staged_key;
  bit          staged;
  int unsigned since_key_load;
  longint      draws         [NumStreams];
  bit [127:0]  block_cache   [NumStreams];
  longint      block_counter [NumStreams];
  key_t        block_key     [NumStreams];

  initial begin
    aes_bound = 1;
    for (int s = 0; s < NumStreams; s++) block_counter[s] = -1;
  end

  function automatic bit index_matches(key_t key, line_addr_t line, set_t [NumSkews-1:0] idx);
    bit [127:0] cipher;
    cbm_aes128(key, {86'd0, line}, cipher);
    for (int s = 0; s < NumSkews; s++) begin
      if (idx[s] != set_t'(cipher[SetW*s+:SetW] & SetMask)) return 0;
    end
    return 1;
  endfunction

  function automatic bit has_line(op_kind_e kind);
    return kind inside {OpRead, OpWrite, OpStash, OpInstall, OpMaintAddr};
  endfunction

  // One block serves four draws, so the last block of each stream is kept
  function automatic rand_t expected_draw(key_t key, int stream, longint draw);
    bit [127:0] cipher;
    if (block_counter[stream] != draw / 4 || block_key[stream] != key) begin
      cbm_aes128(key, {8'(stream), 8'(SliceId), 48'd0, 64'(draw / 4)}, cipher);
      block_cache[stream] = cipher;
      block_counter[stream] = draw / 4;
      block_key[stream] = key;
    end
    return block_cache[stream][32*(draw%4)+:32];
  endfunction

  // INDEX KEYS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      current_key <= '0;
      previous_key <= '0;
      next_key <= '0;
      since_key_load <= KeyGraceCycles;
    end else begin
      if (key_load_i) begin
        previous_key <= current_key;
        current_key <= key_i;
        since_key_load <= 0;
      end else if (since_key_load < KeyGraceCycles) begin
        since_key_load <= since_key_load + 1;
      end
      if (next_load_i) next_key <= next_key_i;
    end
  end

  // INDEX BLOCKS
  // An op held at C11 is checked again in every cycle it stays, which costs
  // time only. The check takes no hold input, so it binds to a cipher with or
  // without one.
  always @(posedge clk_i) begin
    if (rst_ni && c11_o.valid && has_line(c11_o.op.kind) && !c11_o.key_sel) begin
      aes_blocks_checked++;
      if (!index_matches(current_key, c11_o.op.line, c11_o.idx) &&
          !(since_key_load < KeyGraceCycles &&
            index_matches(previous_key, c11_o.op.line, c11_o.idx))) begin
        aes_mismatches++;
        $display("ERROR: %m: line 0x%011h indexed to sets 0x%03h 0x%03h, not AES-128 of it",
                 c11_o.op.line, c11_o.idx[0], c11_o.idx[1]);
      end
      if (rekey_mode_i && !index_matches(next_key, c11_o.op.line, c11_o.nidx)) begin
        aes_mismatches++;
        $display("ERROR: %m: line 0x%011h next-key sets 0x%03h 0x%03h, not AES-128 of it",
                 c11_o.op.line, c11_o.nidx[0], c11_o.nidx[1]);
      end
    end
  end

  // RANDOM DRAWS
  // A RAND_KEY write stages its key, and the streams switch to it in that
  // cycle or some cycles later. The checker finds the switch in the heads:
  // while a key is staged, a head that is not the next draw under the old key
  // must be draw 0 of its stream under the staged key, and from then on every
  // stream counts from 0 under that key. A pop before the switch is of the
  // old key.
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rand_key <= '0;
      staged_key <= '0;
      staged <= 1'b0;
      for (int s = 0; s < NumStreams; s++) draws[s] <= 0;
    end else begin
      automatic longint count[NumStreams];
      automatic key_t   key = rand_key;
      automatic bit     switched = 1'b0;
      for (int s = 0; s < NumStreams; s++) count[s] = draws[s];

      if (staged) begin
        for (int s = 0; s < NumStreams; s++) begin
          if (rand_avail_o[s] && rand_head_o[s] != expected_draw(key, s, count[s]) &&
              rand_head_o[s] == expected_draw(staged_key, s, 0)) begin
            switched = 1'b1;
          end
        end
        if (switched) begin
          key = staged_key;
          for (int s = 0; s < NumStreams; s++) count[s] = 0;
        end
      end

      for (int s = 0; s < NumStreams; s++) begin
        if (rand_avail_o[s]) begin
          automatic rand_t expected;
          expected = expected_draw(key, s, count[s]);
          aes_draws_checked++;
          if (rand_head_o[s] != expected) begin
            aes_mismatches++;
            $display("ERROR: %m: stream %0d draw %0d is 0x%08h, AES-CTR gives 0x%08h", s,
                     count[s], rand_head_o[s], expected);
          end
        end
      end
      if (rand_pop_i.part_pop) begin
        if (!rand_avail_o[rand_pop_i.part_pid]) begin
          aes_mismatches++;
          $display("ERROR: %m: pop of empty stream %0d", rand_pop_i.part_pid);
        end
        count[rand_pop_i.part_pid]++;
      end
      if (rand_pop_i.sys_pop) count[SysStream]++;

      if (rand_key_load_i) begin
        staged_key <= rand_key_i;
        staged <= 1'b1;
      end else if (switched) begin
        staged <= 1'b0;
      end
      rand_key <= key;
      for (int s = 0; s < NumStreams; s++) draws[s] <= count[s];
    end
  end

endmodule

bind cb_cipher cb_cipher_check #(.Cfg(Cfg), .SliceId(SliceId)) u_cipher_check (.*);
