// Single-port bank with a one-entry pending write that forwards to reads.
module cb_data_bank #(
    parameter  int unsigned Depth     = 1024,
    parameter  int unsigned Width     = 576,
    localparam int unsigned AddrWidth = $clog2(Depth)
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 advance_i,     // the D stages move this cycle
    input  logic                 read_i,        // D1 wants a read; done only when advancing
    input  logic [AddrWidth-1:0] read_addr_i,
    input  logic                 write_i,       // D3 write not yet done
    input  logic [AddrWidth-1:0] write_addr_i,
    input  logic [    Width-1:0] write_data_i,
    output logic [    Width-1:0] read_data_o,   // for the read of the last advancing cycle
    output logic                 conflict_o,    // a write would find no slot this cycle
    output logic                 pending_o
);

  // PENDING WRITE
  // The pending entry retires in an advancing cycle without a read. In a
  // frozen cycle it stays, because the op in D2 may still be forwarding
  // from it, and a D3 write goes straight to the array instead.
  logic                 pending_q;
  logic [AddrWidth-1:0] pending_addr_q;
  logic [    Width-1:0] pending_data_q;
  logic [AddrWidth-1:0] read_addr_q;
  logic                 same_line;

  assign same_line  = pending_q && (pending_addr_q == write_addr_i);
  assign conflict_o = write_i && read_i && pending_q && !same_line;
  assign pending_o  = pending_q;

  logic                 ram_req;
  logic                 ram_we;
  logic [AddrWidth-1:0] ram_addr;
  logic [    Width-1:0] ram_wdata;
  logic                 pending_load;
  logic                 pending_clear;

  always_comb begin
    ram_req       = 1'b0;
    ram_we        = 1'b0;
    ram_addr      = read_addr_i;
    ram_wdata     = write_data_i;
    pending_load  = 1'b0;
    pending_clear = 1'b0;

    if (advance_i && read_i) begin
      ram_req      = 1'b1;
      pending_load = write_i;
    end else if (advance_i && write_i && pending_q && !same_line) begin
      ram_req      = 1'b1;
      ram_we       = 1'b1;
      ram_addr     = pending_addr_q;
      ram_wdata    = pending_data_q;
      pending_load = 1'b1;
    end else if (write_i && same_line && !advance_i) begin
      pending_load = 1'b1;
    end else if (write_i) begin
      ram_req       = 1'b1;
      ram_we        = 1'b1;
      ram_addr      = write_addr_i;
      pending_clear = same_line;
    end else if (advance_i && pending_q) begin
      ram_req       = 1'b1;
      ram_we        = 1'b1;
      ram_addr      = pending_addr_q;
      ram_wdata     = pending_data_q;
      pending_clear = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q      <= 1'b0;
      pending_addr_q <= '0;
      read_addr_q    <= '0;
    end else begin
      if (pending_load) begin
        pending_q      <= 1'b1;
        pending_addr_q <= write_addr_i;
      end else if (pending_clear) begin
        pending_q <= 1'b0;
      end
      if (advance_i && read_i) begin
        read_addr_q <= read_addr_i;
      end
    end
  end

  // Payload of the pending entry is not reset; pending_q qualifies it.
  always_ff @(posedge clk_i) begin
    if (pending_load) begin
      pending_data_q <= write_data_i;
    end
  end

  // ARRAY
  logic [Width-1:0] ram_rdata;

  cb_ram_sp #(
      .Depth(Depth),
      .Width(Width)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  assign read_data_o = (pending_q && pending_addr_q == read_addr_q) ? pending_data_q : ram_rdata;

  // ASSERTIONS
  // verilator lint_off SYNCASYNCNET
  // The reset in disable iff looks like a synchronous use to the linter, so that warning is
  // off for the assertions only.
  no_lost_write_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(advance_i && conflict_o));

  one_access_per_cycle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) advance_i && read_i |-> !ram_we);

  known_controls_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {advance_i, read_i, write_i}
  ));
  // verilator lint_on SYNCASYNCNET

endmodule
