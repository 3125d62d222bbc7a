// Memory reads and writes of the MSHRs of one slice.
module cb_mshr_mem
  import cb_pkg::*;
#(
    parameter cb_cfg_t Cfg = CbCfgFull,
    localparam int unsigned Entries = Cfg.NumMshr,
    localparam int unsigned IdxW = (Entries > 1) ? $clog2(Entries) : 1
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    // entry state
    input  pid_t       [ Entries-1:0] pid_i,
    input  line_addr_t [ Entries-1:0] line_i,
    input  strb_t      [ Entries-1:0] mask_i,
    input  line_addr_t [ Entries-1:0] vic_line_i,
    input  logic       [ Entries-1:0] fetch_need_i,
    input  logic       [ Entries-1:0] wr_need_i,
    input  logic       [ Entries-1:0] wr_wait_i,
    input  logic       [ Entries-1:0] vic_send_i,      // victim data is in the buffer
    input  logic       [ Entries-1:0] vic_none_i,
    input  logic       [ Entries-1:0] line_busy_i,
    // line buffer read, one cycle after the grant
    output logic                      mw_req_o,
    output logic                      mw_victim_o,
    output logic       [    IdxW-1:0] mw_idx_o,
    input  logic                      mw_gnt_i,
    input  line_t                     mw_line_i,
    // writeback buffer, which goes first
    input  logic                      wb_wr_valid_i,
    input  cb_mem_wr_t                wb_wr_i,
    output logic                      wb_wr_take_o,
    // memory
    output cb_mem_rd_t                mem_rd_o,
    input  logic                      mem_rd_ready_i,
    output cb_mem_wr_t                mem_wr_o,
    input  logic                      mem_wr_ready_i,
    input  logic       [NumParts-1:0] rd_token_ok_i,
    input  logic       [NumParts-1:0] wr_token_ok_i,
    output logic       [NumParts-1:0] rd_wait_o,
    output logic       [NumParts-1:0] wr_wait_o,
    // transfers taken this cycle
    output logic                      rd_take_o,
    output logic       [    IdxW-1:0] rd_idx_o,
    output logic                      wr_take_o,
    output logic                      offer_victim_o,
    output logic       [    IdxW-1:0] offer_idx_o
);

  // RESET
  logic rst_n;

  cb_rst_stage u_rst_stage (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // READS
  // A round robin over the entries, split by partition. The first entry of
  // each partition in round-robin order, and the order between those firsts,
  // come from registers, so the late token flags from cb_mem only pick the
  // winning partition. The grants are those of cb_rr_arb over the entries
  // whose partition holds tokens.
  logic [Entries-1:0] rd_after;  // entries above the last grant go first
  logic rd_last_valid_q;
  logic [IdxW-1:0] rd_last_q;
  logic [NumParts-1:0][Entries-1:0] part_first;
  logic [NumParts-1:0][IdxW-1:0] part_first_idx;
  logic [NumParts-1:0] part_need;
  logic [NumParts-1:0] part_upper;  // the first entry lies above the last grant
  logic [NumParts-1:0][NumParts-1:0] part_ahead;  // [p][q]: q's first comes before p's
  logic [Entries-1:0] own_first;  // the first entry of its partition
  logic [NumParts-1:0] rd_ready;
  logic [NumParts-1:0] rd_win;
  logic [Entries-1:0] rd_gnt;
  logic [IdxW-1:0] rd_idx;
  logic rd_any;
  logic rd_take;

  assign rd_after[0] = !rd_last_valid_q;

  for (genvar i = 1; i < Entries; i++) begin : gen_rd_after
    assign rd_after[i] = !rd_last_valid_q || IdxW'(i) > rd_last_q;
  end

  always_comb begin
    logic [Entries-1:0] need;
    own_first = '0;
    for (int p = 0; p < NumParts; p++) begin
      for (int i = 0; i < Entries; i++) need[i] = fetch_need_i[i] && pid_i[i] == pid_t'(p);
      part_need[p] = |need;
      part_upper[p] = |(need & rd_after);
      part_first[p] = Entries'(lowest_one(64'(part_upper[p] ? need & rd_after : need)));
      part_first_idx[p] = '0;
      for (int i = 0; i < Entries; i++) begin
        if (part_first[p][i]) part_first_idx[p] |= IdxW'(i);
      end
      own_first = own_first | part_first[p];
    end
    for (int p = 0; p < NumParts; p++) begin
      for (int q = 0; q < NumParts; q++) begin
        part_ahead[p][q] = (part_upper[q] && !part_upper[p]) ||
            (part_upper[q] == part_upper[p] && part_first_idx[q] < part_first_idx[p]);
      end
    end
  end

  assign rd_ready = part_need & rd_token_ok_i;
  assign rd_any = |rd_ready;

  for (genvar p = 0; p < NumParts; p++) begin : gen_rd_win
    assign rd_win[p] = rd_ready[p] && !(|(rd_ready & part_ahead[p]));
  end

  for (genvar i = 0; i < Entries; i++) begin : gen_rd_gnt
    assign rd_gnt[i] = own_first[i] && rd_win[pid_i[i]];
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      rd_last_valid_q <= 1'b0;
      rd_last_q <= '0;
    end else if (rd_take) begin
      rd_last_valid_q <= 1'b1;
      rd_last_q <= rd_idx;
    end
  end

  always_comb begin
    mem_rd_o = '0;
    mem_rd_o.valid = rd_any;
    mem_rd_o.regulated = 1'b1;
    rd_idx = '0;
    for (int p = 0; p < NumParts; p++) begin
      if (rd_win[p]) begin
        rd_idx |= part_first_idx[p];
        mem_rd_o.pid |= pid_t'(p);
      end
    end
    for (int i = 0; i < Entries; i++) begin
      if (rd_gnt[i]) mem_rd_o.line |= line_i[i];
    end
    mem_rd_o.id = MemIdW'(rd_idx);
    rd_wait_o = '0;
    for (int i = 0; i < Entries; i++) begin
      if (fetch_need_i[i]) rd_wait_o[pid_i[i]] = 1'b1;
    end
  end

  assign rd_take   = rd_any && mem_rd_ready_i;
  assign rd_take_o = rd_take;
  assign rd_idx_o  = rd_idx;

  // WRITES
  // An entry sends its victim first and any write of its own line after the
  // victim's B, so one write per entry is in flight and B needs no sorting.
  // The arbiter picks an entry into a register, which then waits for the
  // buffer read port. A granted entry reads its line and offers it for
  // exactly one cycle. If the line is not taken, it is read again later, and
  // the round-robin pointer has already moved past the entry, so a partition
  // waiting for tokens or behind the writeback buffer holds up nobody else.
  logic [Entries-1:0] wr_req;
  logic [Entries-1:0] wr_gnt;
  logic [IdxW-1:0] wr_idx;
  logic wr_any;
  logic pick_load;
  logic pick_q;
  logic pick_victim_q;
  logic [IdxW-1:0] pick_idx_q;
  logic [Entries-1:0] pick_vec_q;  // one-hot of the pick
  logic send;
  logic offer_q;
  logic offer_victim_q;
  logic [IdxW-1:0] offer_idx_q;
  logic [Entries-1:0] offer_vec_q;

  for (genvar i = 0; i < Entries; i++) begin : gen_wr_req
    assign wr_req[i] = (vic_send_i[i] ||
                        (wr_need_i[i] && vic_none_i[i] && !wr_wait_i[i] && !line_busy_i[i])) &&
        wr_token_ok_i[pid_i[i]] && !offer_vec_q[i] && !pick_vec_q[i];
  end

  cb_rr_arb #(
      .N(Entries)
  ) u_wr_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_n),
      .req_i    (wr_req),
      .take_i   (pick_load),
      .gnt_o    (wr_gnt),
      .gnt_idx_o(wr_idx),
      .valid_o  (wr_any)
  );

  // A merge may have made a picked line busy since the pick. Such a pick is
  // dropped and the entry asks again once the D1 write is done.
  assign send = pick_q && (pick_victim_q || !(|(pick_vec_q & line_busy_i)));
  assign pick_load = !send || mw_gnt_i;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      pick_q      <= 1'b0;
      pick_vec_q  <= '0;
      offer_q     <= 1'b0;
      offer_vec_q <= '0;
    end else begin
      if (pick_load) begin
        pick_q     <= wr_any;
        pick_vec_q <= wr_gnt;
      end
      offer_q     <= mw_gnt_i;
      offer_vec_q <= mw_gnt_i ? pick_vec_q : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pick_load) begin
      pick_idx_q    <= wr_idx;
      pick_victim_q <= vic_send_i[wr_idx];
    end
    if (mw_gnt_i) begin
      offer_idx_q    <= pick_idx_q;
      offer_victim_q <= pick_victim_q;
    end
  end

  assign mw_req_o = send;
  assign mw_victim_o = pick_victim_q;
  assign mw_idx_o = pick_idx_q;

  always_comb begin
    mem_wr_o = '0;
    if (wb_wr_valid_i) begin
      mem_wr_o = wb_wr_i;
    end else if (offer_q) begin
      mem_wr_o.valid = 1'b1;
      mem_wr_o.id = MemIdW'(offer_idx_q);
      mem_wr_o.line = offer_victim_q ? vic_line_i[offer_idx_q] : line_i[offer_idx_q];
      mem_wr_o.pid = pid_i[offer_idx_q];
      mem_wr_o.regulated = 1'b1;
      mem_wr_o.data = mw_line_i;
      mem_wr_o.strb = offer_victim_q ? '1 : mask_i[offer_idx_q];
    end
    wr_wait_o = '0;
    for (int i = 0; i < Entries; i++) begin
      if (vic_send_i[i] || (wr_need_i[i] && !wr_wait_i[i])) wr_wait_o[pid_i[i]] = 1'b1;
    end
  end

  assign wb_wr_take_o = wb_wr_valid_i && mem_wr_ready_i;
  assign wr_take_o = !wb_wr_valid_i && offer_q && mem_wr_ready_i;
  assign offer_victim_o = offer_victim_q;
  assign offer_idx_o = offer_idx_q;

  // ASSERTIONS
  pick_vectors_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      pick_vec_q == (pick_q ? (Entries'(1) << pick_idx_q) : '0) &&
      offer_vec_q == (offer_q ? (Entries'(1) << offer_idx_q) : '0));

  read_grant_onehot_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      $onehot0(rd_gnt) && rd_any == (rd_gnt != '0) &&
      (rd_gnt & ~fetch_need_i) == '0 && (!rd_any || rd_token_ok_i[mem_rd_o.pid]));

  picked_victim_waits_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      pick_q && pick_victim_q |-> vic_send_i[pick_idx_q]);

endmodule
