// Data lines reserved for in-flight fills, one entry per MSHR.
module cb_data_resv
  import cb_pkg::*;
#(
    parameter cb_cfg_t Cfg = CbCfgFull
) (
    input logic clk_i,
    input logic rst_ni,
    input logic claim_i,  // an allocation leaves K
    input mshr_id_t claim_mshr_i,
    input line_idx_t claim_line_i,
    input logic release_i,  // its install leaves K, installed or dropped
    input mshr_id_t release_mshr_i,
    input logic fail_i,  // the MSHR's fill failed
    input mshr_id_t fail_mshr_i,
    output logic fail_free_o,  // the failed fill still held its line, which is now free
    output line_idx_t fail_line_o,
    input mshr_id_t [1:0] held_mshr_i,
    input line_idx_t [1:0] held_line_i,
    output logic [1:0] held_o,  // the line is still reserved for that MSHR
    input line_idx_t [1:0] busy_line_i,
    output logic [1:0] busy_o  // some fill holds the line, this cycle's claim included
);

  // RESET
  logic rst_n;

  cb_rst_stage u_rst_stage (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  localparam int unsigned Entries = Cfg.NumMshr;

  logic      [Entries-1:0] valid_q;
  line_idx_t [Entries-1:0] line_q;

  // TABLE
  // A later claim of the same line takes it over, because a victim draw is
  // uniform over every line of the partition, reserved ones included.
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      line_q  <= '0;
    end else begin
      for (int unsigned m = 0; m < Entries; m++) begin
        if (claim_i && claim_mshr_i == mshr_id_t'(m)) begin
          valid_q[m] <= 1'b1;
          line_q[m]  <= claim_line_i;
        end else if (claim_i && line_q[m] == claim_line_i) begin
          valid_q[m] <= 1'b0;
        end else if (release_i && release_mshr_i == mshr_id_t'(m)) begin
          valid_q[m] <= 1'b0;
        end else if (fail_i && fail_mshr_i == mshr_id_t'(m)) begin
          valid_q[m] <= 1'b0;
        end
      end
    end
  end

  // FAILED FILLS
  // A line that a later draw took in this cycle stays with that draw.
  assign fail_line_o = line_q[fail_mshr_i];
  assign fail_free_o = fail_i && valid_q[fail_mshr_i] &&
                       !(claim_i && claim_line_i == line_q[fail_mshr_i]);

  // LOOKUPS
  for (genvar q = 0; q < 2; q++) begin : g_query
    logic [Entries-1:0] busy_match;
    logic [Entries-1:0] held_match;

    always_comb begin
      for (int unsigned m = 0; m < Entries; m++) begin
        busy_match[m] = valid_q[m] && (line_q[m] == busy_line_i[q]);
        held_match[m] = valid_q[m] && (line_q[m] == held_line_i[q]) &&
                        (held_mshr_i[q] == mshr_id_t'(m));
      end
    end

    assign busy_o[q] = (|busy_match) || (claim_i && claim_line_i == busy_line_i[q]);
    assign held_o[q] = |held_match;
  end

  // ASSERTIONS
  // verilator lint_off SYNCASYNCNET
  // The reset in disable iff looks like a synchronous use to the linter, so that warning is
  // off for the assertions only.
  for (genvar m = 0; m < Entries; m++) begin : g_unique
    for (genvar n = m + 1; n < Entries; n++) begin : g_other
      line_reserved_once_a :
      assert property (@(posedge clk_i) disable iff (!rst_n)
          !(valid_q[m] && valid_q[n] && line_q[m] == line_q[n]));
    end
  end

  claim_mshr_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) claim_i |-> 32'(claim_mshr_i) < Entries);

  release_mshr_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      release_i |-> 32'(release_mshr_i) < Entries);

  fail_mshr_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) fail_i |-> 32'(fail_mshr_i) < Entries);

  no_claim_and_release_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) !(claim_i && release_i));
  // verilator lint_on SYNCASYNCNET

endmodule
