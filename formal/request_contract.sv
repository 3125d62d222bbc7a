// Line requests into one slice: routed here, well formed, and held until taken.
module request_contract
  import cb_pkg::*;
(
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic     [NumPorts-1:0] lreq_valid_i,
    input cb_lreq_t [NumPorts-1:0] lreq_i,
    input line_t    [NumPorts-1:0] lreq_data_i,
    input logic     [NumPorts-1:0] lreq_ready_i
);

  logic     [NumPorts-1:0] wait_q;
  cb_lreq_t [NumPorts-1:0] lreq_q;
  line_t    [NumPorts-1:0] data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) wait_q <= '0;
    else wait_q <= lreq_valid_i & ~lreq_ready_i;
  end

  always_ff @(posedge clk_i) begin
    lreq_q <= lreq_i;
    data_q <= lreq_data_i;
  end

  always_comb begin
    for (int unsigned port = 0; port < NumPorts; port++) begin
      assume (slice_of(lreq_i[port].line) == '0);
      assume (32'(lreq_i[port].pid) < NumParts);
      assume (lreq_i[port].write || lreq_i[port].mask == '0);
      assume (!lreq_i[port].stash || lreq_i[port].write);
      if (wait_q[port]) begin
        assume (lreq_valid_i[port]);
        assume (lreq_i[port] == lreq_q[port]);
        assume (lreq_data_i[port] == data_q[port]);
      end
    end
  end

endmodule
