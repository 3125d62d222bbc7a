// Ingress FIFO whose storage is written before the push is known, with a bypass when empty.
module cb_xbar_fifo #(
    parameter type T = logic,
    parameter int unsigned Depth = 4,
    localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic write_i,  // data_i arrives and is stored at the free place, early
    input  T     data_i,
    output logic full_o,
    input  logic take_i,   // the head leaves, late; data_i itself when empty
    output T     data_o,
    output logic empty_o
);

  localparam logic [PtrWidth-1:0] LastEntry = PtrWidth'(Depth - 1);

  T                      storage_q   [Depth];
  logic [  PtrWidth-1:0] write_ptr_q;
  logic [  PtrWidth-1:0] read_ptr_q;
  logic [CountWidth-1:0] count_q;

  // POINTERS
  // An arrival that meets an empty FIFO and leaves at once is not kept. The
  // count is formed from the arrival alone and the late take only chooses,
  // because the take comes from the enqueue grant.
  logic                  push;
  logic                  pop;
  logic [CountWidth-1:0] count_taken;
  logic [CountWidth-1:0] count_kept;

  assign push        = write_i && !(empty_o && take_i);
  assign pop         = take_i && !empty_o;
  assign count_taken = write_i ? count_q : count_q - 1'b1;
  assign count_kept  = write_i ? count_q + 1'b1 : count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else begin
      if (push) begin
        write_ptr_q <= (write_ptr_q == LastEntry) ? '0 : write_ptr_q + 1'b1;
      end
      if (pop) begin
        read_ptr_q <= (read_ptr_q == LastEntry) ? '0 : read_ptr_q + 1'b1;
      end
      if (take_i && !empty_o) begin
        count_q <= count_taken;
      end else if (!take_i) begin
        count_q <= count_kept;
      end
    end
  end

  // STORAGE
  // The place under the write pointer is free, so a write that is not kept
  // overwrites nothing.
  always_ff @(posedge clk_i) begin
    if (write_i) begin
      storage_q[write_ptr_q] <= data_i;
    end
  end

  assign data_o  = storage_q[read_ptr_q];
  assign full_o  = (count_q == CountWidth'(Depth));
  assign empty_o = (count_q == '0);

  // ASSERTIONS
  take_offered_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_i |-> !empty_o || write_i);

  write_when_full_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_i |-> !full_o);

  if (Depth + 1 != 2 ** CountWidth) begin : g_count_range
    count_in_range_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= CountWidth'(Depth));
  end

endmodule
