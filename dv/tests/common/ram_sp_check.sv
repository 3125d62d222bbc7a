// Random traffic against one cb_ram_sp, checked against an array in the testbench.
module ram_sp_check #(
    parameter int unsigned Depth  = 16,
    parameter int unsigned Width  = 8,
    parameter int unsigned Copies = 1,
    parameter int unsigned Ops    = 2000
) (
    input  logic        clk_i,
    input  logic        start_i,
    output logic        done_o,
    output int unsigned errors_o
);

  logic                     req;
  logic                     we;
  logic [$clog2(Depth)-1:0] addr;
  logic [        Width-1:0] wdata;
  logic [        Width-1:0] rdata;

  cb_ram_sp #(
      .Depth (Depth),
      .Width (Width),
      .Copies(Copies)
  ) u_dut (
      .clk_i  (clk_i),
      .req_i  ({Copies{req}}),
      .we_i   ({Copies{we}}),
      .addr_i ({Copies{addr}}),
      .wdata_i(wdata),
      .rdata_o(rdata)
  );

  logic        [Width-1:0] model     [Depth];
  bit                      written   [Depth];
  logic        [Width-1:0] expected;
  bit                      have_read;
  int unsigned             injected;

  function automatic logic [Width-1:0] random_word();
    logic [Width-1:0] word;
    for (int unsigned chunk = 0; chunk < Width; chunk += 32) begin
      word = (word << 32) | Width'($urandom());
    end
    return word;
  endfunction

  initial begin
    done_o    = 1'b0;
    errors_o  = 0;
    have_read = 1'b0;
    injected  = 0;
    req       = 1'b0;
    we        = 1'b0;
    addr      = '0;
    wdata     = '0;
    foreach (written[index]) written[index] = 1'b0;
    wait (start_i);

    for (int unsigned op = 0; op < Ops + 2; op++) begin
      @(negedge clk_i);

      // CHECK HELD OR NEW READ DATA
      if (have_read && rdata !== expected) begin
        errors_o++;
        $display("ram_sp_check %0dx%0d: op %0d read %h, expected %h", Depth, Width, op, rdata,
                 expected);
      end

      // NEXT ACCESS
      req   = (op < Ops) && ($urandom_range(3) != 0);
      we    = $urandom_range(1) == 1;
      addr  = $clog2(Depth)'($urandom_range(Depth - 1));
      wdata = random_word();
      if (req && !we && !written[addr]) we = 1'b1;

      if (req && !we) begin
        expected  = model[addr];
        have_read = 1'b1;
      end
      if (req && we) begin
        model[addr]   = wdata;
        written[addr] = 1'b1;
      end

`ifndef CB_SYNTH_MACROS
      // SOFT ERROR
      // The flip lands at the next edge, after this cycle's read, and a write of the
      // same word in this cycle overwrites it.
      if (op % 97 == 50 && op < Ops) begin
        logic [$clog2(Depth)-1:0] flip_addr;
        logic [        Width-1:0] flip_mask;
        flip_addr = $clog2(Depth)'($urandom_range(Depth - 1));
        flip_mask = random_word();
        if (written[flip_addr]) begin
          u_dut.g_model.inject_error(flip_addr, flip_mask);
          if (!(req && we && addr == flip_addr)) model[flip_addr] ^= flip_mask;
          injected++;
        end
      end
`endif
    end

`ifndef CB_SYNTH_MACROS
    if (injected == 0) begin
      errors_o++;
      $display("ram_sp_check %0dx%0d: no error was injected", Depth, Width);
    end
`endif
    done_o = 1'b1;
  end

endmodule
