// Error injection into one RAM model, by the instance path of its wrapper.
module cb_tb_ram_tap
  import cb_tb_pkg::*;
#(
    parameter int unsigned Width = 64,
    parameter int unsigned AddrWidth = 8
) (
    input logic        clk_i,
    input logic        write_i,
    input logic [31:0] write_addr_i
);

  localparam string Suffix = ".u_tap";

  string path;

  initial begin
    path = $sformatf("%m");
    path = path.substr(0, path.len() - Suffix.len() - 1);
    ram_models[path] = 1;
  end

  // Every tap that writes at an edge stores the same time, so the order of the
  // taps does not matter.
  always @(posedge clk_i) begin
    if (write_i) begin
      ram_written = 1'b1;
      last_ram_write = $time;
    end
  end

  // Requests are carried out between clock edges, so the flip lands at the
  // next edge. One made after a write waits for the edge that stores it,
  // because a flip requested in the cycle of the write would be lost under it.
  always @(inject_go) begin
    automatic cb_inject_t request = inject;
    if (request.kind == InjectAt && request.path == path) begin
      fork
        begin
          if (request.after_write) begin
            do @(negedge clk_i); while (!(write_i && int'(write_addr_i) == request.addr));
          end
          @(negedge clk_i);
          g_model.inject_error(AddrWidth'(request.addr), Width'(request.mask));
        end
      join_none
    end
  end

endmodule

// Each tap takes the widths of its own wrapper. With one tap module for all
// of them, one simulator took the task's argument widths from another RAM and
// cut the mask.
`ifndef CB_SYNTH_MACROS
bind cb_ram_1r1w cb_tb_ram_tap #(
    .Width    (Width),
    .AddrWidth($clog2(Depth))
) u_tap (
    .clk_i       (clk_i),
    .write_i     (we_i),
    .write_addr_i(32'(waddr_i))
);

bind cb_ram_sp cb_tb_ram_tap #(
    .Width    (Width),
    .AddrWidth($clog2(Depth))
) u_tap (
    .clk_i       (clk_i),
    .write_i     (req_i[0] && we_i[0]),
    .write_addr_i(32'(addr_i[0]))
);
`endif
