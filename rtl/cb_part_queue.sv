// Pointers of one partition queue at one slice, with a small entry per position.
module cb_part_queue #(
    parameter type entry_t = logic,
    parameter int unsigned Depth = 24,
    localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    // enqueue
    input  logic                    push_i,
    input  entry_t                  push_entry_i,
    output logic                    full_o,
    // issue
    output logic                    ready_o,         // unissued entry and not blocked
    output entry_t                  issue_entry_o,
    input  logic                    issue_i,
    // commit
    input  logic                    commit_i,        // oldest issued entry committed
    input  logic                    retry_i,         // oldest issued entry retried
    output entry_t                  commit_entry_o,
    input  logic                    wake_i,
    output cb_pkg::gen_t            gen_o,
    // positions, for storage kept outside
    output logic         [PtrW-1:0] write_ptr_o,
    output logic         [PtrW-1:0] issue_ptr_o,
    output logic         [PtrW-1:0] commit_ptr_o
);

  localparam logic [PtrW-1:0] LastEntry = PtrW'(Depth - 1);
  localparam logic [CountW-1:0] FullCount = CountW'(Depth);

  entry_t                    entries_q                          [Depth];
  logic         [  PtrW-1:0] write_ptr_q;
  logic         [  PtrW-1:0] issue_ptr_q;
  logic         [  PtrW-1:0] commit_ptr_q;
  logic         [CountW-1:0] count_q;  // written, not committed
  logic         [CountW-1:0] issued_q;  // issued, not committed
  logic                      blocked_q;
  cb_pkg::gen_t              gen_q;
  logic                      do_issue;

  function automatic logic [PtrW-1:0] next_ptr(logic [PtrW-1:0] ptr);
    return (ptr == LastEntry) ? '0 : ptr + 1'b1;
  endfunction

  assign do_issue = issue_i && !retry_i;

  // POINTERS AND COUNTS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q  <= '0;
      issue_ptr_q  <= '0;
      commit_ptr_q <= '0;
      count_q      <= '0;
      issued_q     <= '0;
    end else begin
      if (push_i) begin
        write_ptr_q <= next_ptr(write_ptr_q);
      end

      if (retry_i) begin
        issue_ptr_q <= commit_ptr_q;
        issued_q    <= '0;
      end else begin
        if (do_issue) begin
          issue_ptr_q <= next_ptr(issue_ptr_q);
        end
        if (commit_i) begin
          commit_ptr_q <= next_ptr(commit_ptr_q);
        end
        issued_q <= issued_q + CountW'(do_issue) - CountW'(commit_i);
      end

      count_q <= count_q + CountW'(push_i) - CountW'(commit_i);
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

  // STORAGE
  always_ff @(posedge clk_i) begin
    if (push_i) begin
      entries_q[write_ptr_q] <= push_entry_i;
    end
  end

  assign full_o  = (count_q == FullCount);
  assign ready_o = (count_q != issued_q) && !blocked_q;
  // Depth need not be a power of two, so an out-of-range pointer reads zero
  // rather than an undefined entry.
  always_comb begin
    issue_entry_o  = '0;
    commit_entry_o = '0;
    if (issue_ptr_q <= LastEntry) begin
      issue_entry_o = entries_q[issue_ptr_q];
    end
    if (commit_ptr_q <= LastEntry) begin
      commit_entry_o = entries_q[commit_ptr_q];
    end
  end
  assign gen_o        = gen_q;
  assign write_ptr_o  = write_ptr_q;
  assign issue_ptr_o  = issue_ptr_q;
  assign commit_ptr_o = commit_ptr_q;

  // ASSERTIONS
  function automatic logic [PtrW-1:0] add_ptr(logic [PtrW-1:0] ptr, logic [CountW-1:0] count);
    int unsigned sum;
    sum = int'(ptr) + int'(count);
    if (sum >= Depth) sum -= Depth;
    return PtrW'(sum);
  endfunction

  count_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= FullCount);

  issued_within_count_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issued_q <= count_q);

  issue_pointer_placed_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_ptr_q == add_ptr(
      commit_ptr_q, issued_q
  ));

  write_pointer_placed_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_ptr_q == add_ptr(
      commit_ptr_q, count_q
  ));

  push_when_full_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> !full_o);

  issue_when_ready_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_i |-> ready_o);

  commit_needs_issued_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (commit_i || retry_i) |-> issued_q != '0);

  commit_or_retry_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(commit_i && retry_i));

  retry_blocks_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) retry_i |=> blocked_q && !ready_o);


  if (Depth < 2) begin : g_depth_check
    $error("cb_part_queue needs a depth of at least two");
  end

endmodule
