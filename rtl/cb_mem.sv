// AXI4 memory master of one slice with per-partition token buckets.
module cb_mem
  import cb_pkg::*;
#(
    // verilator lint_off UNUSEDPARAM
    // Kept for the common unit interface; the memory master has no sized arrays.
    parameter cb_cfg_t Cfg = CbCfgFull
    // verilator lint_on UNUSEDPARAM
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
    output cb_mem_req_t                 axi_req_o,
    input  cb_mem_rsp_t                 axi_rsp_i,
    output logic         [NumParts-1:0] stall_token_o
);

  // Accumulators count 1/256 line and hold at most one window's worth
  localparam int unsigned LineUnits = 256;
  localparam int unsigned AccW = TokenW + 8;
  localparam int unsigned SkidDepth = 2;
  localparam logic [2:0] LineSize = 3'd6;  // 64-byte beats
  localparam logic [3:0] CacheAttr = 4'b0011;  // normal, non-cacheable, bufferable

  typedef struct packed {
    cb_mem_ax_t aw;
    cb_axi_w_t  w;
  } write_t;

  // TOKEN BUCKETS
  logic [NumParts-1:0][AccW-1:0] rd_acc_q;
  logic [NumParts-1:0][AccW-1:0] wr_acc_q;
  logic rd_take;
  logic wr_take;

  function automatic logic [AccW-1:0] bucket_next(logic [AccW-1:0] acc, logic [TokenW-1:0] rate,
                                                  logic spend);
    logic [AccW:0] sum;
    logic [AccW:0] cap;
    cap = {1'b0, rate, 8'h00};
    sum = {1'b0, acc} + (AccW + 1)'(rate);
    if (sum > cap) sum = cap;
    if (spend) sum = sum - (AccW + 1)'(LineUnits);
    return (rate == '0) ? '0 : sum[AccW-1:0];
  endfunction

  for (genvar part = 0; part < NumParts; part++) begin : gen_token_ok
    assign rd_token_ok_o[part] = (part_cfg_i[part].rd_tokens == '0) ||
        (rd_acc_q[part] >= AccW'(LineUnits));
    assign wr_token_ok_o[part] = (part_cfg_i[part].wr_tokens == '0) ||
        (wr_acc_q[part] >= AccW'(LineUnits));
  end

  assign stall_token_o = (rd_wait_i & ~rd_token_ok_o) | (wr_wait_i & ~wr_token_ok_o);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_acc_q <= '0;
      wr_acc_q <= '0;
    end else begin
      for (int unsigned part = 0; part < NumParts; part++) begin
        rd_acc_q[part] <= bucket_next(
            rd_acc_q[part],
            part_cfg_i[part].rd_tokens,
            rd_take && rd_i.regulated && (rd_i.pid == pid_t'(part))
        );
        wr_acc_q[part] <= bucket_next(
            wr_acc_q[part],
            part_cfg_i[part].wr_tokens,
            wr_take && wr_i.regulated && (wr_i.pid == pid_t'(part))
        );
      end
    end
  end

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
      .rst_ni (rst_ni),
      .push_i (rd_take),
      .data_i (ar_in),
      .full_o (ar_full),
      .pop_i  (axi_req_o.ar_valid && axi_rsp_i.ar_ready),
      .data_o (ar_head),
      .empty_o(ar_empty),
      .count_o(ar_count)
  );

  // WRITE ADDRESS AND DATA
  // AW and W of one write leave the same skid entry, each on its own handshake.
  write_t wr_in;
  write_t wr_head;
  logic wr_full;
  logic wr_empty;
  // verilator lint_off UNUSEDSIGNAL
  logic [$clog2(SkidDepth+1)-1:0] wr_count;  // full and empty suffice
  // verilator lint_on UNUSEDSIGNAL
  logic aw_done_q;
  logic w_done_q;
  logic aw_fire;
  logic w_fire;
  logic wr_pop;

  always_comb begin
    wr_in = '0;
    wr_in.aw.id = wr_i.id;
    wr_in.aw.addr = {wr_i.line, {LineOffW{1'b0}}};
    wr_in.aw.size = LineSize;
    wr_in.aw.burst = BurstIncr;
    wr_in.aw.cache = CacheAttr;
    wr_in.w.data = wr_i.data;
    wr_in.w.strb = wr_i.strb;
    wr_in.w.last = 1'b1;
  end

  assign wr_ready_o = !wr_full && (!wr_i.regulated || wr_token_ok_o[wr_i.pid]);
  assign wr_take = wr_i.valid && wr_ready_o;
  assign aw_fire = axi_req_o.aw_valid && axi_rsp_i.aw_ready;
  assign w_fire = axi_req_o.w_valid && axi_rsp_i.w_ready;
  assign wr_pop = !wr_empty && (aw_done_q || aw_fire) && (w_done_q || w_fire);

  cb_fifo #(
      .T    (write_t),
      .Depth(SkidDepth)
  ) u_wr_skid (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (wr_take),
      .data_i (wr_in),
      .full_o (wr_full),
      .pop_i  (wr_pop),
      .data_o (wr_head),
      .empty_o(wr_empty),
      .count_o(wr_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_done_q <= 1'b0;
      w_done_q  <= 1'b0;
    end else if (wr_pop) begin
      aw_done_q <= 1'b0;
      w_done_q  <= 1'b0;
    end else begin
      if (aw_fire) aw_done_q <= 1'b1;
      if (w_fire) w_done_q <= 1'b1;
    end
  end

  // AXI MASTER
  always_comb begin
    axi_req_o = '0;
    axi_req_o.ar = ar_head;
    axi_req_o.ar_valid = !ar_empty;
    axi_req_o.aw = wr_head.aw;
    axi_req_o.aw_valid = !wr_empty && !aw_done_q;
    axi_req_o.w = wr_head.w;
    axi_req_o.w_valid = !wr_empty && !w_done_q;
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
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_req_o.ar_valid && !axi_rsp_i.ar_ready |=> axi_req_o.ar_valid && $stable(
      axi_req_o.ar
  ));

  aw_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_req_o.aw_valid && !axi_rsp_i.aw_ready |=> axi_req_o.aw_valid && $stable(
      axi_req_o.aw
  ));

  w_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_req_o.w_valid && !axi_rsp_i.w_ready |=> axi_req_o.w_valid && $stable(
      axi_req_o.w
  ));

  single_beat_r_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_rsp_i.r_valid |-> axi_rsp_i.r.last);

  regulated_read_has_tokens_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_take && rd_i.regulated |-> rd_token_ok_o[rd_i.pid]);

  regulated_write_has_tokens_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_take && wr_i.regulated |-> wr_token_ok_o[wr_i.pid]);

  for (genvar part = 0; part < NumParts; part++) begin : gen_bucket_assert
    rd_bucket_cap_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rd_acc_q[part] <= {part_cfg_i[part].rd_tokens, 8'h00} || $changed(
        part_cfg_i[part].rd_tokens
    ));
  end

endmodule
