// Pointer checker on every slice, run whenever no op or write is in flight.
module pointer_taps
  import cb_pkg::*;
#(
    parameter cb_cfg_t     Cfg  = CbCfgReduced,
    parameter int unsigned Idle = 2  // cycles without issue before the check
) (
    input logic clk_i,
    input logic rst_ni,
    input logic issue_i,
    input logic init_done_i,
    input logic front_empty_i,  // no op from C1 to T3
    input logic k_valid_i,
    input logic d3_valid_i
);

  localparam int unsigned Ways = Cfg.BaseWays + Cfg.ReserveWays;
  localparam int unsigned Banks = Cfg.TagBanks;
  localparam int unsigned TagCodeW = $bits(cb_tag_entry_t) +
      secded_check_width($bits(cb_tag_entry_t));
  localparam int unsigned RptrCodeW = $bits(cb_rptr_t) + secded_check_width($bits(cb_rptr_t));
  localparam int unsigned IdleW = $clog2(Idle + 1);

  // QUIET POINTS
  // Every stage from C1 to D3 is empty, no tag invalidation is between D3
  // and the tag write buffer, and the posted tag writes and reverse-pointer
  // writes have drained. The invalidation leaves cb_data from a register a
  // cycle after D3, when its reverse pointer is already cleared.
  logic [IdleW-1:0] idle_q;
  logic             quiet;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) idle_q <= '0;
    else if (issue_i) idle_q <= '0;
    else if (32'(idle_q) < Idle) idle_q <= idle_q + 1'b1;
  end

  assign quiet = init_done_i && 32'(idle_q) == Idle && front_empty_i && !u_mshr.k1_valid &&
      !k_valid_i && !u_data.u_stage.d1_q.valid && !u_data.u_stage.d2_q.valid && !d3_valid_i &&
      !u_data.tinv_req_o.valid && !u_tag.u_inv.tinv_q.valid && u_tag.wbuf_count == '0 &&
      u_data.rptr_pending == '0;

  // STORED POINTERS
  logic [NumSkews-1:0][Cfg.TagSets-1:0][Ways-1:0][TagCodeW-1:0] tag_code;
  logic [Cfg.Clusters-1:0][Cfg.LinesPerCluster-1:0][RptrCodeW-1:0] rptr_code;

  for (genvar skew = 0; skew < NumSkews; skew++) begin : g_skew
    for (genvar set = 0; set < Cfg.TagSets; set++) begin : g_set
      for (genvar way = 0; way < Ways; way++) begin : g_way
        assign tag_code[skew][set][way] =
            u_tag.g_skew[skew].g_bank[set%Banks].u_bank.g_way[way].u_ram.g_model.memory_q[set/Banks];
      end
    end
  end

  for (genvar cluster = 0; cluster < Cfg.Clusters; cluster++) begin : g_cluster
    for (genvar line = 0; line < Cfg.LinesPerCluster; line++) begin : g_line
      assign rptr_code[cluster][line] =
          u_data.g_cluster[cluster].u_rptr_bank.u_ram.g_model.memory_q[line];
    end
  end

  pointer_check #(
      .Sets     (Cfg.TagSets),
      .Ways     (Ways),
      .Clusters (Cfg.Clusters),
      .Lines    (Cfg.LinesPerCluster),
      .TagCodeW (TagCodeW),
      .RptrCodeW(RptrCodeW)
  ) u_check (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .quiet_i    (quiet),
      .tag_code_i (tag_code),
      .rptr_code_i(rptr_code)
  );

endmodule

bind cb_slice pointer_taps #(
    .Cfg(Cfg)
) u_pointer_taps (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .issue_i      (issue_valid_i),
    .init_done_i  (status_o.init_done),
    .front_empty_i(cipher_empty && tag_empty),
    .k_valid_i    (k_stage.valid),
    .d3_valid_i   (d3.valid)
);
