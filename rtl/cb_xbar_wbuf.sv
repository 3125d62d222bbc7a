// Write-data slots of one upstream port at one slice.
module cb_xbar_wbuf #(
    parameter  int unsigned Slots = 8,
    parameter  int unsigned Width = 512,
    parameter  int unsigned MaskW = 64,
    parameter  int unsigned RowW  = 9,
    localparam int unsigned SlotW = (Slots > 1) ? $clog2(Slots) : 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    // allocate on request accept
    output logic             free_o,
    output logic [SlotW-1:0] alloc_slot_o,
    input  logic             alloc_i,
    input  logic [Width-1:0] alloc_data_i,
    input  logic [MaskW-1:0] alloc_mask_i,
    // queue row of the slot's request, set at enqueue
    input  logic             tag_i,
    input  logic [SlotW-1:0] tag_slot_i,
    input  logic [ RowW-1:0] tag_row_i,
    // byte mask, read in the same cycle
    input  logic [SlotW-1:0] mask_slot_i,
    output logic [MaskW-1:0] mask_o,
    // release at commit, by queue row
    input  logic             release_i,
    input  logic [ RowW-1:0] release_row_i,
    // read, data the next cycle
    input  logic             read_i,
    input  logic [SlotW-1:0] read_slot_i,
    output logic [Width-1:0] read_data_o
);

  logic [Slots-1:0] busy_q;
  logic [Slots-1:0] tagged_q;
  logic [ RowW-1:0] rows_q         [Slots];
  logic [Slots-1:0] alloc_onehot;
  logic [Slots-1:0] tag_onehot;
  logic [Slots-1:0] release_onehot;

  // LOWEST FREE SLOT
  always_comb begin
    alloc_slot_o = '0;
    for (int index = Slots - 1; index >= 0; index--) begin
      if (!busy_q[index]) alloc_slot_o = SlotW'(index);
    end
  end

  assign free_o = !(&busy_q);

  always_comb begin
    alloc_onehot               = '0;
    tag_onehot                 = '0;
    alloc_onehot[alloc_slot_o] = alloc_i;
    tag_onehot[tag_slot_i]     = tag_i;
  end

  // RELEASE BY ROW
  // Only one queued request holds a row at a time, so at most one slot matches.
  always_comb begin
    for (int unsigned index = 0; index < Slots; index++) begin
      release_onehot[index] = release_i && tagged_q[index] && (rows_q[index] == release_row_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q   <= '0;
      tagged_q <= '0;
    end else begin
      busy_q   <= (busy_q & ~release_onehot) | alloc_onehot;
      tagged_q <= (tagged_q & ~release_onehot & ~alloc_onehot) | tag_onehot;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tag_i) begin
      rows_q[tag_slot_i] <= tag_row_i;
    end
  end

  // MASKS
  // Masks sit in flops beside the data so that the issue stage can read one in
  // the cycle it picks a write, which keeps them out of the partition queues.
  logic [MaskW-1:0] masks_q[Slots];

  always_ff @(posedge clk_i) begin
    if (alloc_i) begin
      masks_q[alloc_slot_o] <= alloc_mask_i;
    end
  end

  always_comb begin
    mask_o = '0;
    for (int unsigned index = 0; index < Slots; index++) begin
      mask_o |= masks_q[index] & {MaskW{mask_slot_i == SlotW'(index)}};
    end
  end

  // STORAGE
  cb_ram_1r1w #(
      .Depth(Slots),
      .Width(Width)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (alloc_i),
      .waddr_i(alloc_slot_o),
      .wdata_i(alloc_data_i),
      .re_i   (read_i),
      .raddr_i(read_slot_i),
      .rdata_o(read_data_o)
  );

  // ASSERTIONS
  alloc_when_free_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_i |-> free_o);

  release_one_slot_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) release_i |-> $onehot(release_onehot));

  release_busy_slot_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (release_onehot & ~busy_q) == '0);

  tag_busy_slot_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tag_i |-> (busy_q[tag_slot_i] || alloc_onehot[tag_slot_i]) && !tagged_q[tag_slot_i]);

  read_busy_slot_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_i |-> busy_q[read_slot_i]);


  if (Slots < 2) begin : g_slots_check
    $error("cb_xbar_wbuf needs at least two slots");
  end

endmodule
