// Single-port bank with a one-entry pending write that forwards to reads.
module cb_data_bank #(
    parameter  int unsigned Depth     = 1024,
    parameter  int unsigned Width     = 576,
    parameter  int unsigned Copies    = 1,             // drivers of the array's controls
    localparam int unsigned AddrWidth = $clog2(Depth)
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 advance_i,      // the D stages move this cycle
    input  logic                 read_i,         // D1 wants a read; done only when advancing
    input  logic [AddrWidth-1:0] read_addr_i,    // from a register, as is write_addr_i
    input  logic                 write_i,        // D3 write not yet done
    input  logic [AddrWidth-1:0] write_addr_i,
    input  logic [    Width-1:0] write_data_i,
    output logic [    Width-1:0] read_data_o,    // for the read of the last advancing cycle
    output logic                 conflict_o,     // a write would find no slot this cycle
    output logic                 pending_o,
    output logic                 pending_next_o  // pending_o of the next cycle
);

  // RESET
  logic rst_n;

  cb_rst_stage u_rst_stage (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // PENDING WRITE
  // The pending entry retires in an advancing cycle without a read. In a
  // frozen cycle it stays, because the op in D2 may still be forwarding
  // from it, and a D3 write goes straight to the array instead.
  logic                 pending_q;
  logic [AddrWidth-1:0] pending_addr_q;
  logic [    Width-1:0] pending_data_q;
  logic [AddrWidth-1:0] read_addr_q;
  (* keep = "true" *)logic                 same_line;  // the control copies below start here
  (* keep = "true" *)logic                 write_wanted;

  assign write_wanted = write_i;
  assign same_line = pending_q && (pending_addr_q == write_addr_i);
  assign conflict_o = write_i && read_i && pending_q && !same_line;
  assign pending_o = pending_q;

  logic             ram_req;
  logic             ram_we;
  logic [Width-1:0] ram_wdata;
  logic             pending_load;
  logic             pending_clear;

  always_comb begin
    ram_req       = 1'b0;
    ram_we        = 1'b0;
    ram_wdata     = write_data_i;
    pending_load  = 1'b0;
    pending_clear = 1'b0;

    if (advance_i && read_i) begin
      ram_req      = 1'b1;
      pending_load = write_wanted;
    end else if (advance_i && write_wanted && pending_q && !same_line) begin
      ram_req      = 1'b1;
      ram_we       = 1'b1;
      ram_wdata    = pending_data_q;
      pending_load = 1'b1;
    end else if (write_wanted && same_line && !advance_i) begin
      pending_load = 1'b1;
    end else if (write_wanted) begin
      ram_req       = 1'b1;
      ram_we        = 1'b1;
      pending_clear = same_line;
    end else if (advance_i && pending_q) begin
      ram_req       = 1'b1;
      ram_we        = 1'b1;
      ram_wdata     = pending_data_q;
      pending_clear = 1'b1;
    end
  end

  assign pending_next_o = pending_load || (pending_q && !pending_clear);

  // ARRAY CONTROLS
  // The address does not wait for write_i or the pending compare. Whenever the array
  // is used, an advancing cycle without a read writes the pending entry back (its line
  // is the D3 line when the two match), and a frozen cycle writes the D3 line.
  logic [AddrWidth-1:0] ram_addr;

  always_comb begin
    if (!advance_i) begin
      ram_addr = write_addr_i;
    end else if (read_i) begin
      ram_addr = read_addr_i;
    end else if (pending_q) begin
      ram_addr = pending_addr_q;
    end else begin
      ram_addr = write_addr_i;
    end
  end

  // The controls are built once per group of tiles, so that no gate drives the pins of
  // every tile. dont_touch keeps synthesis from joining the copies again, and the kept
  // write request and line compare keep the copies small.
  (* dont_touch = "true" *) logic [Copies-1:0] copy_req;
  (* dont_touch = "true" *) logic [Copies-1:0] copy_we;
  (* dont_touch = "true" *) logic [Copies-1:0][AddrWidth-1:0] copy_addr;

  for (genvar copy = 0; copy < Copies; copy++) begin : g_copy
    assign copy_req[copy]  = ram_req;
    assign copy_we[copy]   = ram_we;
    assign copy_addr[copy] = ram_addr;
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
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
      .Depth (Depth),
      .Width (Width),
      .Copies(Copies)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (copy_req),
      .we_i   (copy_we),
      .addr_i (copy_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  assign read_data_o = (pending_q && pending_addr_q == read_addr_q) ? pending_data_q : ram_rdata;

  // ASSERTIONS
  // verilator lint_off SYNCASYNCNET
  // The reset in disable iff looks like a synchronous use to the linter, so that warning is
  // off for the assertions only.
  no_lost_write_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) !(advance_i && conflict_o));

  one_access_per_cycle_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) advance_i && read_i |-> !ram_we);

  known_controls_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) !$isunknown(
      {advance_i, read_i, write_i}
  ));
  // verilator lint_on SYNCASYNCNET

endmodule
