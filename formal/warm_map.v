// Registers of the warm start lose their reset and start from any value.
(* techmap_celltype = "$aldff" *)
module warm_aldff (
    CLK,
    ALOAD,
    AD,
    D,
    Q
);
  parameter WIDTH = 1;
  parameter CLK_POLARITY = 1'b1;
  parameter ALOAD_POLARITY = 1'b1;

  input CLK;
  input ALOAD;
  input [WIDTH-1:0] AD;
  input [WIDTH-1:0] D;
  output [WIDTH-1:0] Q;

  \$dff #(
      .WIDTH(WIDTH),
      .CLK_POLARITY(CLK_POLARITY)
  ) _TECHMAP_REPLACE_ (
      .CLK(CLK),
      .D(D),
      .Q(Q)
  );
endmodule

(* techmap_celltype = "$aldffe" *)
module warm_aldffe (
    CLK,
    ALOAD,
    AD,
    EN,
    D,
    Q
);
  parameter WIDTH = 1;
  parameter CLK_POLARITY = 1'b1;
  parameter ALOAD_POLARITY = 1'b1;
  parameter EN_POLARITY = 1'b1;

  input CLK;
  input ALOAD;
  input [WIDTH-1:0] AD;
  input EN;
  input [WIDTH-1:0] D;
  output [WIDTH-1:0] Q;

  \$dffe #(
      .WIDTH(WIDTH),
      .CLK_POLARITY(CLK_POLARITY),
      .EN_POLARITY(EN_POLARITY)
  ) _TECHMAP_REPLACE_ (
      .CLK(CLK),
      .EN(EN),
      .D(D),
      .Q(Q)
  );
endmodule
