// AXI4 memory master of one slice with per-partition token buckets.
module cb_mem
  import cb_pkg::*;
#(
    // verilator lint_off UNUSEDPARAM
    // Kept for the common unit interface; the memory master has no sized arrays.
    parameter cb_cfg_t Cfg = CbCfgFull,
    // verilator lint_on UNUSEDPARAM
    parameter type axi_req_t = cb_mem_req_t,
    parameter type axi_rsp_t = cb_mem_rsp_t
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  cb_part_cfg_t [NumParts-1:0] part_cfg_i,
    input  cb_mem_rd_t                  rd_i,
    output logic                        rd_ready_o,
    input  cb_mem_wr_t                  wr_i,
    output logic                        wr_ready_o,
    output logic         [NumParts-1:0] rd_token_ok_o,
    output logic         [NumParts-1:0] wr_token_ok_o,
    input  logic         [NumParts-1:0] rd_wait_i,
    input  logic         [NumParts-1:0] wr_wait_i,
    output cb_mem_rret_t                rret_o,
    output cb_mem_bret_t                bret_o,
    output axi_req_t                    axi_req_o,
    input  axi_rsp_t                    axi_rsp_i,
    output logic         [NumParts-1:0] stall_token_o
);

  // RESET
  logic rst_n;

  cb_rst_stage u_rst_stage (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // Accumulators count 1/256 line and hold at most one window's worth
  localparam int unsigned LineUnits = 256;
  localparam int unsigned AccW = TokenW + 8;
  localparam int unsigned SkidDepth = 4;
  localparam logic [2:0] LineSize = 3'd6;  // 64-byte beats
  localparam logic [3:0] CacheAttr = 4'b0011;  // normal, non-cacheable, bufferable

  // TOKEN BUCKETS
  logic [NumParts-1:0][AccW-1:0] rd_acc_q;
  logic [NumParts-1:0][AccW-1:0] wr_acc_q;
  logic rd_take;
  logic wr_take;

  function automatic logic [AccW-1:0] bucket_next(logic [AccW-1:0] acc, logic [TokenW-1:0] rate,
                                                  logic spend);
    logic [AccW:0] sum;
    logic [AccW:0] cap;
    logic [AccW:0] spent;
    logic below_line;
    cap = {1'b0, rate, 8'h00};
    sum = {1'b0, acc} + (AccW + 1)'(rate);
    below_line = sum < (AccW + 1)'(LineUnits);
    if (sum > cap) sum = cap;
    // A rate written over 0 leaves the old rate's flag set for one cycle, so a
    // transaction can issue with less than one line in the bucket. It empties
    // the bucket instead of wrapping it. The spend select is kept last, after
    // the clamp, because it is on the token flag's loop.
    spent = below_line ? '0 : sum - (AccW + 1)'(LineUnits);
    if (spend) sum = spent;
    return (rate == '0) ? '0 : sum[AccW-1:0];
  endfunction

  logic [NumParts-1:0][AccW-1:0] rd_acc_next;
  logic [NumParts-1:0][AccW-1:0] wr_acc_next;
  logic [NumParts-1:0] rd_token_ok_q;
  logic [NumParts-1:0] wr_token_ok_q;

  always_comb begin
    for (int unsigned part = 0; part < NumParts; part++) begin
      rd_acc_next[part] = bucket_next(
        rd_acc_q[part],
        part_cfg_i[part].rd_tokens,
        rd_take && rd_i.regulated && (rd_i.pid == pid_t'(part))
      );
      wr_acc_next[part] = bucket_next(
        wr_acc_q[part],
        part_cfg_i[part].wr_tokens,
        wr_take && wr_i.regulated && (wr_i.pid == pid_t'(part))
      );
    end
  end

  // The token flags are registered from the next bucket values, so the MSHR
  // write and read arbiters start from flops. A new rate is therefore seen by
  // the flags one cycle after it arrives.
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      rd_acc_q <= '0;
      wr_acc_q <= '0;
      rd_token_ok_q <= '0;
      wr_token_ok_q <= '0;
    end else begin
      rd_acc_q <= rd_acc_next;
      wr_acc_q <= wr_acc_next;
      for (int unsigned part = 0; part < NumParts; part++) begin
        rd_token_ok_q[part] <= (part_cfg_i[part].rd_tokens == '0) ||
            (rd_acc_next[part] >= AccW'(LineUnits));
        wr_token_ok_q[part] <= (part_cfg_i[part].wr_tokens == '0) ||
            (wr_acc_next[part] >= AccW'(LineUnits));
      end
    end
  end

  assign rd_token_ok_o = rd_token_ok_q;
  assign wr_token_ok_o = wr_token_ok_q;
  assign stall_token_o = (rd_wait_i & ~rd_token_ok_o) | (wr_wait_i & ~wr_token_ok_o);

  // READ ADDRESS
  cb_mem_ax_t ar_in;
  cb_mem_ax_t ar_head;
  logic ar_full;
  logic ar_empty;
  // verilator lint_off UNUSEDSIGNAL
  logic [$clog2(SkidDepth+1)-1:0] ar_count;  // full and empty suffice
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    ar_in = '0;
    ar_in.id = rd_i.id;
    ar_in.addr = {rd_i.line, {LineOffW{1'b0}}};
    ar_in.size = LineSize;
    ar_in.burst = BurstIncr;
    ar_in.cache = CacheAttr;
  end

  assign rd_ready_o = !ar_full && (!rd_i.regulated || rd_token_ok_o[rd_i.pid]);
  assign rd_take = rd_i.valid && rd_ready_o;

  cb_fifo #(
      .T    (cb_mem_ax_t),
      .Depth(SkidDepth)
  ) u_ar_skid (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .push_i (rd_take),
      .data_i (ar_in),
      .full_o (ar_full),
      .pop_i  (axi_req_o.ar_valid && axi_rsp_i.ar_ready),
      .data_o (ar_head),
      .empty_o(ar_empty),
      .count_o(ar_count)
  );

  // WRITE ADDRESS AND DATA
  // AW and W of one write enter separate skids together. A W beat leaves only
  // after its AW, which memory models and many slaves expect.
  localparam int unsigned CreditW = $clog2(SkidDepth + 1);

  cb_mem_ax_t aw_in;
  cb_mem_ax_t aw_head;
  cb_axi_w_t w_in;
  cb_axi_w_t w_head;
  logic aw_full;
  logic aw_empty;
  logic w_full;
  logic w_empty;
  logic aw_fire;
  logic w_fire;
  logic [CreditW-1:0] aw_ahead_q;  // AWs sent whose W has not left
  // verilator lint_off UNUSEDSIGNAL
  logic [$clog2(SkidDepth+1)-1:0] aw_count;  // full and empty suffice
  logic [$clog2(SkidDepth+1)-1:0] w_count;
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    aw_in = '0;
    aw_in.id = wr_i.id;
    aw_in.addr = {wr_i.line, {LineOffW{1'b0}}};
    aw_in.size = LineSize;
    aw_in.burst = BurstIncr;
    aw_in.cache = CacheAttr;
    w_in.data = wr_i.data;
    w_in.strb = wr_i.strb;
    w_in.last = 1'b1;
  end

  assign wr_ready_o = !aw_full && !w_full && (!wr_i.regulated || wr_token_ok_o[wr_i.pid]);
  assign wr_take = wr_i.valid && wr_ready_o;
  assign aw_fire = axi_req_o.aw_valid && axi_rsp_i.aw_ready;
  assign w_fire = axi_req_o.w_valid && axi_rsp_i.w_ready;

  cb_fifo #(
      .T    (cb_mem_ax_t),
      .Depth(SkidDepth)
  ) u_aw_skid (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .push_i (wr_take),
      .data_i (aw_in),
      .full_o (aw_full),
      .pop_i  (aw_fire),
      .data_o (aw_head),
      .empty_o(aw_empty),
      .count_o(aw_count)
  );

  cb_fifo #(
      .T    (cb_axi_w_t),
      .Depth(SkidDepth)
  ) u_w_skid (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .push_i (wr_take),
      .data_i (w_in),
      .full_o (w_full),
      .pop_i  (w_fire),
      .data_o (w_head),
      .empty_o(w_empty),
      .count_o(w_count)
  );

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      aw_ahead_q <= '0;
    end else begin
      aw_ahead_q <= aw_ahead_q + CreditW'(aw_fire) - CreditW'(w_fire);
    end
  end

  // AXI MASTER
  always_comb begin
    axi_req_o = '0;
    axi_req_o.ar = ar_head;
    axi_req_o.ar_valid = !ar_empty;
    axi_req_o.aw = aw_head;
    axi_req_o.aw_valid = !aw_empty;
    axi_req_o.w = w_head;
    axi_req_o.w_valid = !w_empty && (aw_ahead_q != '0);
    axi_req_o.r_ready = 1'b1;
    axi_req_o.b_ready = 1'b1;
  end

  // RESPONSES
  always_comb begin
    rret_o = '0;
    rret_o.valid = axi_rsp_i.r_valid;
    rret_o.id = axi_rsp_i.r.id;
    rret_o.resp = axi_rsp_i.r.resp;
    rret_o.data = axi_rsp_i.r.data;
    bret_o = '0;
    bret_o.valid = axi_rsp_i.b_valid;
    bret_o.id = axi_rsp_i.b.id;
    bret_o.resp = axi_rsp_i.b.resp;
  end

  // ASSERTIONS
  ar_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      axi_req_o.ar_valid && !axi_rsp_i.ar_ready |=> axi_req_o.ar_valid && $stable(
      axi_req_o.ar
  ));

  aw_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      axi_req_o.aw_valid && !axi_rsp_i.aw_ready |=> axi_req_o.aw_valid && $stable(
      axi_req_o.aw
  ));

  w_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      axi_req_o.w_valid && !axi_rsp_i.w_ready |=> axi_req_o.w_valid && $stable(
      axi_req_o.w
  ));

  w_after_aw_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) axi_req_o.w_valid |-> aw_ahead_q != '0);

  single_beat_r_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) axi_rsp_i.r_valid |-> axi_rsp_i.r.last);

  regulated_read_has_tokens_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      rd_take && rd_i.regulated |-> rd_token_ok_o[rd_i.pid]);

  regulated_write_has_tokens_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      wr_take && wr_i.regulated |-> wr_token_ok_o[wr_i.pid]);

  for (genvar part = 0; part < NumParts; part++) begin : gen_bucket_assert
    token_flags_current_a :
    assert property (@(posedge clk_i) disable iff (!rst_n) $past(
        rst_n
    ) && $stable(
        part_cfg_i[part]
    ) |-> rd_token_ok_o[part] == ((part_cfg_i[part].rd_tokens == '0) ||
                                  (rd_acc_q[part] >= AccW'(LineUnits))) && wr_token_ok_o[part] ==
        ((part_cfg_i[part].wr_tokens == '0) || (wr_acc_q[part] >= AccW'(LineUnits))));


    rd_bucket_cap_a :
    assert property (@(posedge clk_i) disable iff (!rst_n)
        rd_acc_q[part] <= {part_cfg_i[part].rd_tokens, 8'h00} || $changed(
        part_cfg_i[part].rd_tokens
    ));

    wr_bucket_cap_a :
    assert property (@(posedge clk_i) disable iff (!rst_n)
        wr_acc_q[part] <= {part_cfg_i[part].wr_tokens, 8'h00} || $changed(
        part_cfg_i[part].wr_tokens
    ));
  end

endmodule
