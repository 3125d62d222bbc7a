// Same-ID order checker on every upstream port.
bind cb_port port_order_check #(
    .IdBits    (cb_pkg::UpIdW),
    .CheckLines(1'b0)
) u_order_check (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .axi_req_i(axi_req_i),
    .axi_rsp_i(axi_rsp_o),
    .arm_i    (1'b1)
);
