// Pointer and order checks of the flop FIFO and the partition queue at depth three.
module queue_pointers #(
    parameter int unsigned Depth = 3,
    parameter int unsigned DataW = 2,
    parameter int unsigned Reach = 0,  // see reach_goals
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input logic             clk_i,
    input logic             rst_ni,
    // fifo
    input logic             fifo_push_i,
    input logic [DataW-1:0] fifo_data_i,
    input logic             fifo_pop_i,
    // partition queue
    input logic             queue_push_i,
    input logic [DataW-1:0] queue_entry_i,
    input logic             queue_issue_i,
    input logic             queue_commit_i,
    input logic             queue_retry_i,
    input logic             queue_wake_i
);

  typedef logic [DataW-1:0] data_t;

  // UNITS
  logic               fifo_full;
  logic               fifo_empty;
  data_t              fifo_data;
  logic [CountW-1:0]  fifo_count;

  cb_fifo #(
      .T    (data_t),
      .Depth(Depth)
  ) u_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (fifo_push_i),
      .data_i (fifo_data_i),
      .full_o (fifo_full),
      .pop_i  (fifo_pop_i),
      .data_o (fifo_data),
      .empty_o(fifo_empty),
      .count_o(fifo_count)
  );

  localparam int unsigned PtrW = $clog2(Depth);

  logic               queue_full;
  logic               queue_ready;
  cb_pkg::gen_t       queue_gen;
  logic [PtrW-1:0]    queue_write_ptr;
  logic [PtrW-1:0]    queue_issue_ptr;
  logic [PtrW-1:0]    queue_commit_ptr;

  cb_part_queue #(
      .Depth(Depth)
  ) u_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (queue_push_i),
      .full_o      (queue_full),
      .ready_o     (queue_ready),
      .issue_i     (queue_issue_i),
      .commit_i    (queue_commit_i),
      .retry_i     (queue_retry_i),
      .wake_i      (queue_wake_i),
      .gen_o       (queue_gen),
      .write_ptr_o (queue_write_ptr),
      .issue_ptr_o (queue_issue_ptr),
      .commit_ptr_o(queue_commit_ptr)
  );

  // The entries sit outside the queue, as in the crossbar's queue RAM
  data_t [Depth-1:0]  queue_store_q;
  data_t              queue_issue_entry;
  data_t              queue_commit_entry;

  always_ff @(posedge clk_i) begin
    if (queue_push_i) queue_store_q[queue_write_ptr] <= queue_entry_i;
  end

  assign queue_issue_entry  = queue_store_q[queue_issue_ptr];
  assign queue_commit_entry = queue_store_q[queue_commit_ptr];

  // REFERENCE QUEUES
  // Shift-register models: entry 0 is the oldest. The partition queue model
  // also keeps how many of its oldest entries are issued and not committed.
  logic               first_q = 1'b1;  // formal start only
  data_t [Depth-1:0]  fifo_model_q;
  logic [CountW-1:0]  fifo_model_count_q;
  data_t [Depth-1:0]  queue_model_q;
  logic [CountW-1:0]  queue_model_count_q;
  logic [CountW-1:0]  queue_model_issued_q;
  logic               queue_model_blocked_q;
  cb_pkg::gen_t       queue_model_gen_q;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fifo_model_count_q <= '0;
    end else begin
      fifo_model_count_q <= fifo_model_count_q + CountW'(fifo_push_i) - CountW'(fifo_pop_i);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned index = 0; index < Depth; index++) begin
      if (fifo_pop_i) begin
        if (fifo_push_i && (CountW'(index + 1) == fifo_model_count_q)) begin
          fifo_model_q[index] <= fifo_data_i;
        end else if (index + 1 < Depth) begin
          fifo_model_q[index] <= fifo_model_q[index+1];
        end
      end else if (fifo_push_i && (CountW'(index) == fifo_model_count_q)) begin
        fifo_model_q[index] <= fifo_data_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_model_count_q   <= '0;
      queue_model_issued_q  <= '0;
      queue_model_blocked_q <= 1'b0;
      queue_model_gen_q     <= '0;
    end else begin
      queue_model_count_q <= queue_model_count_q + CountW'(queue_push_i) - CountW'(queue_commit_i);
      if (queue_retry_i) begin
        queue_model_issued_q  <= '0;
        queue_model_blocked_q <= 1'b1;
        queue_model_gen_q     <= queue_model_gen_q + 1'b1;
      end else begin
        queue_model_issued_q <= queue_model_issued_q + CountW'(queue_issue_i) -
            CountW'(queue_commit_i);
        if (queue_wake_i) begin
          queue_model_blocked_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned index = 0; index < Depth; index++) begin
      if (queue_commit_i) begin
        if (queue_push_i && (CountW'(index + 1) == queue_model_count_q)) begin
          queue_model_q[index] <= queue_entry_i;
        end else if (index + 1 < Depth) begin
          queue_model_q[index] <= queue_model_q[index+1];
        end
      end else if (queue_push_i && (CountW'(index) == queue_model_count_q)) begin
        queue_model_q[index] <= queue_entry_i;
      end
    end
  end

  // INPUT CONTRACT
  // Pushes respect full and pops, issues, commits and retries respect what the
  // model holds. Commit and retry never share a cycle.
  always_comb begin
    assume (rst_ni == !first_q);
    if (!first_q) begin
      assume (!fifo_push_i || (fifo_model_count_q != CountW'(Depth)));
      assume (!fifo_pop_i || (fifo_model_count_q != '0));
      assume (!queue_push_i || (queue_model_count_q != CountW'(Depth)));
      assume (!queue_issue_i || queue_ready);
      assume (!(queue_issue_i && queue_retry_i));
      assume (!(queue_commit_i && queue_retry_i));
      assume (!(queue_commit_i || queue_retry_i) || (queue_model_issued_q != '0));
    end
  end

  // RING ORDER
  // Pointer p advanced by n places on the ring of Depth entries. The commit,
  // issue and write pointers sit in that order, at most Depth apart.
  function automatic int unsigned ring_add(int unsigned pointer, int unsigned places);
    int unsigned sum;
    sum = pointer + places;
    if (sum >= Depth) sum -= Depth;
    return sum;
  endfunction

  fifo_write_pointer_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      int'(u_fifo.write_ptr_q) == ring_add(u_fifo.read_ptr_q, u_fifo.count_q));

  queue_issue_pointer_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      int'(queue_issue_ptr) == ring_add(queue_commit_ptr, queue_model_issued_q));

  queue_write_pointer_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      int'(queue_write_ptr) == ring_add(queue_commit_ptr, queue_model_count_q));

  // FIFO PROPERTIES
  fifo_count_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fifo_count == fifo_model_count_q);

  fifo_count_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fifo_count <= CountW'(Depth));

  fifo_flags_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (fifo_full == (fifo_model_count_q == CountW'(Depth))) &&
      (fifo_empty == (fifo_model_count_q == '0)));

  fifo_head_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fifo_empty || (fifo_data == fifo_model_q[0]));

  // PARTITION QUEUE PROPERTIES
  // The entry at the issue pointer is the oldest unissued one and the entry at
  // the commit pointer the oldest uncommitted one, so after a rewind the same
  // entries issue again in order, none missing and none twice.
  queue_full_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      queue_full == (queue_model_count_q == CountW'(Depth)));

  queue_issued_within_count_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      queue_model_issued_q <= queue_model_count_q);

  queue_ready_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      queue_ready == ((queue_model_count_q != queue_model_issued_q) && !queue_model_blocked_q));

  queue_issue_entry_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !queue_ready || (queue_issue_entry == queue_model_q[queue_model_issued_q]));

  queue_commit_entry_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (queue_model_issued_q == '0) || (queue_commit_entry == queue_model_q[0]));

  queue_gen_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) queue_gen == queue_model_gen_q);

  // REACHABILITY
  // Both units run full and wrap, and a retry rewinds two issued entries.
  logic fifo_wrapped_q;
  logic queue_wrapped_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fifo_wrapped_q  <= 1'b0;
      queue_wrapped_q <= 1'b0;
    end else begin
      if (fifo_push_i && fifo_count == CountW'(Depth - 1)) fifo_wrapped_q <= 1'b1;
      if (queue_push_i && queue_write_ptr == PtrW'(Depth - 1)) queue_wrapped_q <= 1'b1;
    end
  end

  localparam int unsigned Goals = 3;

  logic [Goals-1:0] goal;

  assign goal[0] = fifo_full && fifo_wrapped_q && fifo_pop_i;
  assign goal[1] = queue_full && queue_wrapped_q && queue_commit_i;
  assign goal[2] = queue_retry_i && queue_model_issued_q >= CountW'(2);

  reach_goals #(
      .Goals(Goals),
      .Reach(Reach)
  ) u_reach (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .goal_i(goal)
  );

endmodule
