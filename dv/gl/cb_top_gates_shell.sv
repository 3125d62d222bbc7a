// Stand-in for cb_top that holds its gate-level netlist at the reduced configuration.
module cb_top
  import cb_pkg::*;
#(
    parameter cb_cfg_t Cfg = CbCfgReduced
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  cb_up_req_t  [ NumPorts-1:0] up_req_i,
    output cb_up_rsp_t  [ NumPorts-1:0] up_rsp_o,
    output cb_mem_req_t [NumSlices-1:0] mem_req_o,
    input  cb_mem_rsp_t [NumSlices-1:0] mem_rsp_i,
    input  cb_apb_req_t                 apb_req_i,
    output cb_apb_rsp_t                 apb_rsp_o,
    output logic                        irq_o
);

  // The netlist was synthesized for one configuration only.
  if (Cfg != CbCfgReduced) begin : g_cfg_check
    $fatal(1, "the cb_top netlist holds the reduced configuration only");
  end

  cb_top_gates u_gates (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .up_req_i (up_req_i),
      .up_rsp_o (up_rsp_o),
      .mem_req_o(mem_req_o),
      .mem_rsp_i(mem_rsp_i),
      .apb_req_i(apb_req_i),
      .apb_rsp_o(apb_rsp_o),
      .irq_o    (irq_o)
  );

endmodule
