// Random traffic against one cb_ram_1r1w, checked against an array in the testbench.
module ram_1r1w_check #(
    parameter int unsigned Depth = 16,
    parameter int unsigned Width = 8,
    parameter int unsigned Ops   = 2000
) (
    input  logic        clk_i,
    input  logic        start_i,
    output logic        done_o,
    output int unsigned errors_o
);

  logic                     we;
  logic [$clog2(Depth)-1:0] waddr;
  logic [        Width-1:0] wdata;
  logic                     re;
  logic [$clog2(Depth)-1:0] raddr;
  logic [        Width-1:0] rdata;

  cb_ram_1r1w #(
      .Depth(Depth),
      .Width(Width)
  ) u_dut (
      .clk_i  (clk_i),
      .rst_ni (1'b1),
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(wdata),
      .re_i   (re),
      .raddr_i(raddr),
      .rdata_o(rdata)
  );

  logic        [Width-1:0] model      [Depth];
  bit                      written    [Depth];
  logic        [Width-1:0] expected;
  bit                      have_read;
  int unsigned             same_cycle;

  function automatic logic [Width-1:0] random_word();
    logic [Width-1:0] word;
    for (int unsigned chunk = 0; chunk < Width; chunk += 32) begin
      word = (word << 32) | Width'($urandom());
    end
    return word;
  endfunction

  initial begin
    done_o     = 1'b0;
    errors_o   = 0;
    have_read  = 1'b0;
    same_cycle = 0;
    we         = 1'b0;
    re         = 1'b0;
    waddr      = '0;
    raddr      = '0;
    wdata      = '0;
    foreach (written[index]) written[index] = 1'b0;
    wait (start_i);

    for (int unsigned op = 0; op < Ops + 2; op++) begin
      @(negedge clk_i);

      // CHECK HELD OR NEW READ DATA
      if (have_read && rdata !== expected) begin
        errors_o++;
        $display("ram_1r1w_check %0dx%0d: op %0d read %h, expected %h", Depth, Width, op, rdata,
                 expected);
      end

      // NEXT ACCESS
      we    = (op < Ops) && ($urandom_range(2) != 0);
      waddr = $clog2(Depth)'($urandom_range(Depth - 1));
      wdata = random_word();
      re    = (op < Ops) && ($urandom_range(2) != 0);
      raddr = $clog2(Depth)'($urandom_range(Depth - 1));
      if (re && we && $urandom_range(7) == 0) raddr = waddr;
      if (re && !written[raddr]) re = 1'b0;

      // A read of the address being written sees the old word.
      if (re) begin
        expected  = model[raddr];
        have_read = 1'b1;
        if (we && raddr == waddr) same_cycle++;
      end
      if (we) begin
        model[waddr]   = wdata;
        written[waddr] = 1'b1;
      end
    end

    if (same_cycle == 0) begin
      errors_o++;
      $display("ram_1r1w_check %0dx%0d: no read met a write to its address", Depth, Width);
    end
    done_o = 1'b1;
  end

endmodule
