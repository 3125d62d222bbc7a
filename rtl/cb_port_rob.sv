// Read reorder buffer of one upstream port, with the R channel.
module cb_port_rob #(
    parameter cb_pkg::cb_cfg_t Cfg = cb_pkg::CbCfgFull,
    localparam int unsigned Entries = Cfg.RobEntries,
    localparam int unsigned IdxWidth = $clog2(Entries)
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    // allocation, one line of a burst
    input  logic                                  alloc_i,
    input  logic              [cb_pkg::UpIdW-1:0] alloc_id_i,
    input  logic              [cb_pkg::UpIdW-1:0] stay_id_i,      // alloc_id_i of the next cycle
    input  logic              [cb_pkg::UpIdW-1:0] pop_id_i,       // the same after a pop
    input  logic                                  pop_i,          // the address queue pops
    input  logic              [              7:0] alloc_beats_i,  // beats of the line minus one
    input  logic                                  alloc_last_i,   // last line of its burst
    input  logic                                  alloc_err_i,    // answered SLVERR, never sent
    output logic                                  alloc_ready_o,
    output cb_pkg::rob_tag_t                      alloc_tag_o,
    // line responses
    input  logic                                  rdrsp_valid_i,
    input  cb_pkg::cb_rdrsp_t                     rdrsp_i,
    // R channel
    output logic                                  r_valid_o,
    output cb_pkg::cb_up_r_t                      r_o,
    input  logic                                  r_ready_i
);

  import cb_pkg::*;

  localparam int unsigned OutDepth = 2;
  localparam int unsigned OutCountWidth = $clog2(OutDepth + 1);

  typedef logic [IdxWidth-1:0] index_t;

  // ENTRY POOL
  logic                            release_valid;
  index_t                          release_idx;
  index_t                          alloc_idx;
  logic   [Entries-1:0]            entry_valid;
  logic   [Entries-1:0]            entry_head;
  logic   [Entries-1:0][UpIdW-1:0] entry_id;

  cb_port_order #(
      .Entries(Entries),
      .IdWidth(UpIdW)
  ) u_order (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .alloc_i      (alloc_i),
      .alloc_id_i   (alloc_id_i),
      .stay_id_i    (stay_id_i),
      .pop_id_i     (pop_id_i),
      .pop_i        (pop_i),
      .free_o       (alloc_ready_o),
      .alloc_idx_o  (alloc_idx),
      .release_i    (release_valid),
      .release_idx_i(release_idx),
      .valid_o      (entry_valid),
      .head_o       (entry_head),
      .id_o         (entry_id)
  );

  assign alloc_tag_o = RobTagW'(alloc_idx);

  // ENTRY STATE
  logic   [Entries-1:0]      done_q;
  logic   [Entries-1:0]      last_q;
  logic   [Entries-1:0]      nodata_q;
  logic   [Entries-1:0][1:0] resp_q;
  logic   [Entries-1:0][7:0] beats_q;
  logic   [Entries-1:0]      one_beat_q;  // the line ends with its first beat
  index_t                    rsp_idx;

  assign rsp_idx = index_t'(rdrsp_i.tag);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q     <= '0;
      last_q     <= '0;
      nodata_q   <= '0;
      resp_q     <= '0;
      beats_q    <= '0;
      one_beat_q <= '0;
    end else begin
      if (rdrsp_valid_i) begin
        done_q[rsp_idx] <= 1'b1;
        resp_q[rsp_idx] <= (rdrsp_i.resp == RespExOkay) ? RespOkay : rdrsp_i.resp;
      end
      if (alloc_i) begin
        done_q[alloc_idx]     <= alloc_err_i;
        resp_q[alloc_idx]     <= alloc_err_i ? RespSlvErr : RespOkay;
        nodata_q[alloc_idx]   <= alloc_err_i;
        last_q[alloc_idx]     <= alloc_last_i;
        beats_q[alloc_idx]    <= alloc_beats_i;
        one_beat_q[alloc_idx] <= alloc_beats_i == '0;
      end
    end
  end

  // LINE DATA
  logic   read_enable;
  index_t read_idx;
  line_t  read_data;

  cb_ram_1r1w #(
      .Depth(Entries),
      .Width(DataW)
  ) u_data (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (rdrsp_valid_i),
      .waddr_i(rsp_idx),
      .wdata_i(rdrsp_i.data),
      .re_i   (read_enable),
      .raddr_i(read_idx),
      .rdata_o(read_data)
  );

  // BEAT SEQUENCER
  // One beat per cycle. A line with several beats keeps the sequencer until
  // its last beat, and other IDs may take the next line slot.
  logic   [Entries-1:0] ready_entries;
  logic   [Entries-1:0] grant;
  index_t               grant_idx;
  logic                 grant_valid;
  logic                 cur_active_q;
  index_t               cur_idx_q;
  logic   [        7:0] cur_left_q;  // beats of the current line still to issue
  logic                 cur_last_q;
  logic                 credit;
  logic                 issue;
  logic                 entry_done;

  assign ready_entries = entry_valid & entry_head & done_q;

  cb_rr_arb #(
      .N(Entries)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (ready_entries),
      .take_i   (issue && !cur_active_q),
      .gnt_o    (grant),
      .gnt_idx_o(grant_idx),
      .valid_o  (grant_valid)
  );

  logic [OutCountWidth-1:0] out_count;
  logic                     read_pending_q;

  assign credit   = (32'(out_count) + 32'(read_pending_q)) < OutDepth;
  assign read_idx = cur_active_q ? cur_idx_q : grant_idx;
  // The granted entry's fields are picked by the one-hot grant, which spares the index
  // the load of every select.
  logic [7:0] grant_beats;
  logic       grant_one_beat;

  always_comb begin
    grant_beats    = '0;
    grant_one_beat = 1'b0;
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      grant_beats |= grant[entry] ? beats_q[entry] : '0;
      grant_one_beat |= grant[entry] && one_beat_q[entry];
    end
  end

  assign issue         = credit && (cur_active_q || grant_valid);
  assign read_enable   = issue;
  // The last beat is known from flags, so the release does not wait for a count compare
  assign entry_done    = cur_active_q ? cur_last_q : grant_one_beat;

  assign release_valid = issue && entry_done;
  assign release_idx   = read_idx;

  // The count is decremented only while a line is current, because the granted
  // entry's count arrives late from the arbiter.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_active_q <= 1'b0;
      cur_idx_q    <= '0;
      cur_left_q   <= '0;
      cur_last_q   <= 1'b0;
    end else if (issue) begin
      cur_active_q <= !entry_done;
      cur_idx_q    <= read_idx;
      cur_left_q   <= cur_active_q ? cur_left_q - 8'd1 : grant_beats;
      cur_last_q   <= cur_active_q ? cur_left_q == 8'd2 : grant_beats == 8'd1;
    end
  end

  // READ PIPE
  // The beat's fields are read a cycle after issue from the issued entry, whose fields
  // hold until its index is offered again two cycles after the release. This keeps
  // the arbiter off their selects.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_pending_q <= 1'b0;
    end else begin
      read_pending_q <= issue;
    end
  end

  // OUTPUT SKID
  // A beat goes straight out when the skid is empty and is caught there
  // otherwise, so R holds its payload under backpressure.
  cb_up_r_t read_beat;
  cb_up_r_t skid_head;
  logic     skid_empty;
  logic     skid_push;
  logic     skid_pop;

  always_comb begin
    read_beat.id   = entry_id[cur_idx_q];
    read_beat.data = nodata_q[cur_idx_q] ? '0 : read_data;
    read_beat.resp = resp_q[cur_idx_q];
    read_beat.last = last_q[cur_idx_q] && !cur_active_q;
  end

  assign skid_push = read_pending_q && !(skid_empty && r_ready_i);
  assign skid_pop  = !skid_empty && r_ready_i;

  // verilator lint_off PINCONNECTEMPTY
  // The skid is kept from filling by the credit check, so its full flag is not needed.
  cb_fifo #(
      .T    (cb_up_r_t),
      .Depth(OutDepth)
  ) u_skid (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (skid_push),
      .data_i (read_beat),
      .full_o (),
      .pop_i  (skid_pop),
      .data_o (skid_head),
      .empty_o(skid_empty),
      .count_o(out_count)
  );
  // verilator lint_on PINCONNECTEMPTY

  assign r_valid_o = !skid_empty || read_pending_q;
  assign r_o       = skid_empty ? read_beat : skid_head;

  // ASSERTIONS
  rsp_to_waiting_entry_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rdrsp_valid_i |-> entry_valid[rsp_idx] && !done_q[rsp_idx] && !nodata_q[rsp_idx]);

  rsp_tag_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rdrsp_valid_i |-> 32'(rdrsp_i.tag) < Entries);

  rsp_not_to_new_entry_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rdrsp_valid_i && alloc_i |-> rsp_idx != alloc_idx);

  last_flag_matches_count_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cur_active_q |-> cur_last_q == (cur_left_q == 8'd1));

  current_entry_ready_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cur_active_q |-> ready_entries[cur_idx_q]);

  grant_one_hot_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant));

  skid_never_overflows_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(out_count) + 32'(read_pending_q) <= OutDepth);

  r_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      r_valid_o && !r_ready_i |=> r_valid_o && $stable(
      r_o
  ));

  r_never_exokay_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_valid_o |-> r_o.resp != RespExOkay);

endmodule
