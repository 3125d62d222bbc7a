// Proof stand-in for the SECDED encoder: check bits zero, data unchanged.
module cb_secded_enc #(
    parameter  int unsigned DataWidth  = 64,
    localparam int unsigned CheckWidth = cb_pkg::secded_check_width(DataWidth),
    localparam int unsigned CodeWidth  = DataWidth + CheckWidth
) (
    input  logic [DataWidth-1:0] data_i,
    output logic [CodeWidth-1:0] code_o
);

  assign code_o = {{CheckWidth{1'b0}}, data_i};

endmodule
