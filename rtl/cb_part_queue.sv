// Pointers and retry state of one partition queue at one slice.
module cb_part_queue #(
    parameter  int unsigned Depth = 24,
    localparam int unsigned PtrW  = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    // enqueue
    input  logic                    push_i,
    output logic                    full_o,
    // issue
    output logic                    ready_o,      // unissued entry and not blocked
    input  logic                    issue_i,
    // commit
    input  logic                    commit_i,     // oldest issued entry committed
    input  logic                    retry_i,      // oldest issued entry retried
    input  logic                    wake_i,
    output cb_pkg::gen_t            gen_o,
    // positions, for storage kept outside
    output logic         [PtrW-1:0] write_ptr_o,
    output logic         [PtrW-1:0] issue_ptr_o,
    output logic         [PtrW-1:0] commit_ptr_o
);

  localparam logic [PtrW-1:0] LastEntry = PtrW'(Depth - 1);

  // The lap bit flips at every wrap, so equal positions tell full from empty.
  typedef struct packed {
    logic            lap;
    logic [PtrW-1:0] pos;
  } place_t;

  place_t       write_q;
  place_t       issue_q;
  place_t       commit_q;
  logic         blocked_q;
  cb_pkg::gen_t gen_q;
  logic         do_issue;

  function automatic place_t next_place(place_t place);
    place_t next;
    next.lap = (place.pos == LastEntry) ? !place.lap : place.lap;
    next.pos = (place.pos == LastEntry) ? '0 : place.pos + 1'b1;
    return next;
  endfunction

  assign do_issue = issue_i && !retry_i;

  // POINTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q  <= '0;
      issue_q  <= '0;
      commit_q <= '0;
    end else begin
      if (push_i) begin
        write_q <= next_place(write_q);
      end

      if (retry_i) begin
        issue_q <= commit_q;
      end else begin
        if (do_issue) begin
          issue_q <= next_place(issue_q);
        end
        if (commit_i) begin
          commit_q <= next_place(commit_q);
        end
      end
    end
  end

  // RETRY STATE
  // A wake in the retry cycle belongs to an older cause and is ignored.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      blocked_q <= 1'b0;
      gen_q     <= '0;
    end else if (retry_i) begin
      blocked_q <= 1'b1;
      gen_q     <= gen_q + 1'b1;
    end else if (wake_i) begin
      blocked_q <= 1'b0;
    end
  end

  assign full_o       = (write_q.lap != commit_q.lap) && (write_q.pos == commit_q.pos);
  assign ready_o      = (issue_q != write_q) && !blocked_q;
  assign gen_o        = gen_q;
  assign write_ptr_o  = write_q.pos;
  assign issue_ptr_o  = issue_q.pos;
  assign commit_ptr_o = commit_q.pos;

  // ASSERTIONS
  function automatic int unsigned distance(place_t from, place_t to);
    if (from.lap == to.lap) return int'(to.pos) - int'(from.pos);
    return Depth - int'(from.pos) + int'(to.pos);
  endfunction

  if (Depth != 2 ** PtrW) begin : g_range_check
    positions_in_range_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        write_q.pos <= LastEntry && issue_q.pos <= LastEntry && commit_q.pos <= LastEntry);
  end

  written_within_depth_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) distance(commit_q, write_q) <= Depth);

  issued_within_written_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) distance(
      commit_q, issue_q
  ) <= distance(
      commit_q, write_q
  ));

  push_when_full_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> !full_o);

  issue_when_ready_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_i |-> ready_o);

  commit_needs_issued_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (commit_i || retry_i) |-> issue_q != commit_q);

  commit_or_retry_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(commit_i && retry_i));

  retry_blocks_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) retry_i |=> blocked_q && !ready_o);

  if (Depth < 2) begin : g_depth_check
    $error("cb_part_queue needs a depth of at least two");
  end

endmodule
