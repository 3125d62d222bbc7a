// Write-data slots of one upstream port at one slice.
module cb_xbar_wbuf #(
    parameter  int unsigned Slots     = 16,
    parameter  int unsigned Width     = 512,
    parameter  int unsigned WordW     = 64,
    localparam int unsigned SlotW     = (Slots > 1) ? $clog2(Slots) : 1,
    localparam int unsigned Words     = Width / WordW,
    localparam int unsigned WordCodeW = WordW + cb_pkg::secded_check_width(WordW),
    localparam int unsigned CodeW     = Words * WordCodeW
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    // allocate on request accept
    output logic             free_o,
    output logic [SlotW-1:0] alloc_slot_o,
    input  logic             alloc_i,
    input  logic [Width-1:0] alloc_data_i,
    // release after commit
    input  logic             release_i,
    input  logic [SlotW-1:0] release_slot_i,
    // read, code words the next cycle
    input  logic             read_i,
    input  logic [SlotW-1:0] read_slot_i,
    output logic [CodeW-1:0] read_code_o
);

  logic [Slots-1:0] busy_q;
  logic [Slots-1:0] alloc_onehot;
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
    alloc_onehot                   = '0;
    release_onehot                 = '0;
    alloc_onehot[alloc_slot_o]     = alloc_i;
    release_onehot[release_slot_i] = release_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
    end else begin
      busy_q <= (busy_q & ~release_onehot) | alloc_onehot;
    end
  end

  // STORAGE
  logic [CodeW-1:0] alloc_code;

  for (genvar word = 0; word < Words; word++) begin : g_word
    cb_secded_enc #(
        .DataWidth(WordW)
    ) u_enc (
        .data_i(alloc_data_i[word*WordW+:WordW]),
        .code_o(alloc_code[word*WordCodeW+:WordCodeW])
    );
  end

  cb_ram_1r1w #(
      .Depth(Slots),
      .Width(CodeW)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (alloc_i),
      .waddr_i(alloc_slot_o),
      .wdata_i(alloc_code),
      .re_i   (read_i),
      .raddr_i(read_slot_i),
      .rdata_o(read_code_o)
  );

  // ASSERTIONS
  alloc_when_free_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_i |-> free_o);

  release_busy_slot_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) release_i |-> busy_q[release_slot_i]);

  read_busy_slot_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_i |-> busy_q[read_slot_i]);

  if (Slots < 2) begin : g_slots_check
    $error("cb_xbar_wbuf needs at least two slots");
  end

  if (Words * WordW != Width) begin : g_width_check
    $error("cb_xbar_wbuf needs a whole number of code words");
  end

endmodule
