// Empty RAM and SECDED modules, so that a proof takes their outputs as free inputs.
(* blackbox *)
module cb_ram_sp #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 64
) (
    input  logic                     clk_i,
    input  logic                     req_i,
    input  logic                     we_i,
    input  logic [$clog2(Depth)-1:0] addr_i,
    input  logic [        Width-1:0] wdata_i,
    output logic [        Width-1:0] rdata_o
);
endmodule

(* blackbox *)
module cb_ram_1r1w #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 64
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     we_i,
    input  logic [$clog2(Depth)-1:0] waddr_i,
    input  logic [        Width-1:0] wdata_i,
    input  logic                     re_i,
    input  logic [$clog2(Depth)-1:0] raddr_i,
    output logic [        Width-1:0] rdata_o
);
endmodule

(* blackbox *)
module cb_secded_enc #(
    parameter  int unsigned DataWidth = 64,
    localparam int unsigned CodeWidth = DataWidth + cb_pkg::secded_check_width(DataWidth)
) (
    input  logic [DataWidth-1:0] data_i,
    output logic [CodeWidth-1:0] code_o
);
endmodule

(* blackbox *)
module cb_secded_dec #(
    parameter  int unsigned DataWidth = 64,
    localparam int unsigned CodeWidth = DataWidth + cb_pkg::secded_check_width(DataWidth)
) (
    input  logic [CodeWidth-1:0] code_i,
    output logic [DataWidth-1:0] data_o,
    output logic                 corrected_o,
    output logic                 uncorrectable_o
);
endmodule
