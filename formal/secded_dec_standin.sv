// Proof stand-in for the SECDED decoder: data passed unchanged, never an error.
module cb_secded_dec #(
    parameter  int unsigned DataWidth  = 64,
    localparam int unsigned CheckWidth = cb_pkg::secded_check_width(DataWidth),
    localparam int unsigned CodeWidth  = DataWidth + CheckWidth
) (
    // verilator lint_off UNUSEDSIGNAL
    input  logic [CodeWidth-1:0] code_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic [DataWidth-1:0] data_o,
    output logic                 corrected_o,
    output logic                 uncorrectable_o
);

  assign data_o = code_i[DataWidth-1:0];
  assign corrected_o = 1'b0;
  assign uncorrectable_o = 1'b0;

endmodule
