// Register settings that the whole-slice proofs allow: held from reset, as the registers allow them.
module settings_contract
  import cb_pkg::*;
#(
    parameter cb_cfg_t Cfg = CbCfgReduced
) (
    input cb_part_cfg_t [NumParts-1:0] part_cfg_i,
    input logic         [    WayW-1:0] rsv_ways_i,
    input logic         [  ShareW-1:0] rekey_share_i
);

  // Partitions own disjoint clusters, and MSHR limits are those the MSHR
  // register accepts.
  always_comb begin
    for (int unsigned part = 0; part < NumParts; part++) begin
      assume (part_cfg_i[part].clusters[MaxClusters-1:Cfg.Clusters] == '0);
      assume (part_cfg_i[part].mshr_max != '0);
      assume (part_cfg_i[part].mshr_max <= MshrCountW'(Cfg.NumMshr));
      assume (part_cfg_i[part].mshr_min <= part_cfg_i[part].mshr_max);
    end
    for (int unsigned cluster = 0; cluster < Cfg.Clusters; cluster++) begin
      logic owned;
      owned = 1'b0;
      for (int unsigned part = 0; part < NumParts; part++) begin
        if (part_cfg_i[part].clusters[cluster]) begin
          assume (!owned);
          owned = 1'b1;
        end
      end
    end
    assume (rsv_ways_i <= WayW'(Cfg.ReserveWays));
    assume (rekey_share_i < ShareW'(16));
  end

endmodule
