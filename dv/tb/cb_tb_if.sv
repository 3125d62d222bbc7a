interface cb_sys_if (
    input logic clk
);
  logic rst_n;
  logic irq;
endinterface
