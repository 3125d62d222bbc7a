// Reset from an unknown state with idle inputs, then check that every control output is known.
module tb_reset_x;
  import cb_pkg::*;

  localparam cb_cfg_t Cfg = CbCfgReduced;
  localparam int unsigned ResetCycles = 10;
  localparam int unsigned CheckCycles = 64;

  logic clk;
  initial clk = 1'b0;
  always #5 clk = !clk;

  logic                        rst_n;
  cb_up_req_t  [ NumPorts-1:0] up_req;
  cb_up_rsp_t  [ NumPorts-1:0] up_rsp;
  cb_mem_req_t [NumSlices-1:0] mem_req;
  cb_mem_rsp_t [NumSlices-1:0] mem_rsp;
  cb_apb_req_t                 apb_req;
  cb_apb_rsp_t                 apb_rsp;
  logic                        irq;

  cb_top #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .up_req_i (up_req),
      .up_rsp_o (up_rsp),
      .mem_req_o(mem_req),
      .mem_rsp_i(mem_rsp),
      .apb_req_i(apb_req),
      .apb_rsp_o(apb_rsp),
      .irq_o    (irq)
  );

  // CONTROL OUTPUTS
  int unsigned errors = 0;

  function automatic void check_known(string name, logic value, int unsigned cycle);
    if ($isunknown(value)) begin
      errors++;
      if (errors <= 20) $display("ERROR cycle %0d after reset: %s is unknown", cycle, name);
    end
  endfunction

  task automatic check_outputs(int unsigned cycle);
    for (int p = 0; p < NumPorts; p++) begin
      check_known($sformatf("up_rsp_o[%0d].aw_ready", p), up_rsp[p].aw_ready, cycle);
      check_known($sformatf("up_rsp_o[%0d].w_ready", p), up_rsp[p].w_ready, cycle);
      check_known($sformatf("up_rsp_o[%0d].b_valid", p), up_rsp[p].b_valid, cycle);
      check_known($sformatf("up_rsp_o[%0d].ar_ready", p), up_rsp[p].ar_ready, cycle);
      check_known($sformatf("up_rsp_o[%0d].r_valid", p), up_rsp[p].r_valid, cycle);
    end
    for (int s = 0; s < NumSlices; s++) begin
      check_known($sformatf("mem_req_o[%0d].aw_valid", s), mem_req[s].aw_valid, cycle);
      check_known($sformatf("mem_req_o[%0d].w_valid", s), mem_req[s].w_valid, cycle);
      check_known($sformatf("mem_req_o[%0d].b_ready", s), mem_req[s].b_ready, cycle);
      check_known($sformatf("mem_req_o[%0d].ar_valid", s), mem_req[s].ar_valid, cycle);
      check_known($sformatf("mem_req_o[%0d].r_ready", s), mem_req[s].r_ready, cycle);
    end
    check_known("apb_rsp_o.pready", apb_rsp.pready, cycle);
    check_known("irq_o", irq, cycle);
  endtask

  // STIMULUS
  // Every valid, ready and select is low, and every payload stays unknown, so
  // no control output may depend on a payload that nothing qualifies.
  initial begin
    up_req  = 'x;
    mem_rsp = 'x;
    apb_req = 'x;
    for (int p = 0; p < NumPorts; p++) begin
      up_req[p].aw_valid = 1'b0;
      up_req[p].w_valid  = 1'b0;
      up_req[p].b_ready  = 1'b0;
      up_req[p].ar_valid = 1'b0;
      up_req[p].r_ready  = 1'b0;
    end
    for (int s = 0; s < NumSlices; s++) begin
      mem_rsp[s].aw_ready = 1'b0;
      mem_rsp[s].w_ready  = 1'b0;
      mem_rsp[s].b_valid  = 1'b0;
      mem_rsp[s].ar_ready = 1'b0;
      mem_rsp[s].r_valid  = 1'b0;
    end
    apb_req.psel    = 1'b0;
    apb_req.penable = 1'b0;
    rst_n = 1'b0;
    repeat (ResetCycles) @(posedge clk);
    rst_n <= 1'b1;

    for (int unsigned cycle = 0; cycle < CheckCycles; cycle++) begin
      @(negedge clk);
      check_outputs(cycle);
    end
    if (errors == 0) begin
      $display("PASS reset_x: every control output known for %0d cycles after reset", CheckCycles);
    end else begin
      $error("FAIL reset_x: %0d unknown control outputs", errors);
    end
    $finish;
  end

endmodule
