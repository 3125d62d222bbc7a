// Warm start of a slice: lines resident at the first step, with every pointer and count consistent.
module warm_taps
  import cb_pkg::*;
#(
    parameter cb_cfg_t Cfg = CbCfgReduced
) (
    input logic         clk_i,
    input cb_cfg_regs_t cfg_i
);

  localparam int unsigned Sets = Cfg.TagSets;
  localparam int unsigned Ways = Cfg.BaseWays + Cfg.ReserveWays;
  localparam int unsigned Banks = Cfg.TagBanks;
  localparam int unsigned Clusters = Cfg.Clusters;
  localparam int unsigned Lines = Cfg.LinesPerCluster;
  localparam int unsigned OffsetW = $clog2(Lines);

  logic first_q = 1'b1;  // formal start only

  always_ff @(posedge clk_i) first_q <= 1'b0;

  // DECODED STATE
  // The stand-in coders leave the payload in the low bits of each codeword.
  cb_tag_entry_t [NumSkews-1:0][Sets-1:0][Ways-1:0] entry;
  cb_rptr_t      [Clusters-1:0][Lines-1:0]          rptr;
  logic          [Clusters-1:0][Lines-1:0]          free;
  logic          [NumParts-1:0][OccW-1:0]           occupancy;

  for (genvar skew = 0; skew < NumSkews; skew++) begin : g_skew
    for (genvar set = 0; set < Sets; set++) begin : g_set
      for (genvar way = 0; way < Ways; way++) begin : g_way
        assign entry[skew][set][way] = cb_tag_entry_t'(
            u_tag.g_skew[skew].g_bank[set%Banks].u_bank.g_way[way].u_ram.g_model.memory_q[set/Banks]);
      end
    end
  end

  for (genvar cluster = 0; cluster < Clusters; cluster++) begin : g_cluster
    for (genvar line = 0; line < Lines; line++) begin : g_line
      assign rptr[cluster][line] =
          cb_rptr_t'(u_data.g_cluster[cluster].u_rptr_bank.u_ram.g_model.memory_q[line]);
    end
  end

  assign free      = u_data.u_free.free_q;
  assign occupancy = u_evict.occ_q;

  // Every tag bank walks from its own copy of the walk register.
  logic [NumSkews-1:0][Banks-1:0] port_walk;

  for (genvar skew = 0; skew < NumSkews; skew++) begin : g_port_skew
    for (genvar bank = 0; bank < Banks; bank++) begin : g_port_bank
      assign port_walk[skew][bank] = u_tag.g_skew[skew].g_bank[bank].u_port.init_busy_q;
    end
  end

  // START STATE
  // The init walks have ended. Tags and reverse pointers form a bijection, no
  // line is held twice, and the free bitmap and the occupancy counts follow
  // the reverse pointers. The harness places each tag in its epoch's set.
  always_comb begin
    if (first_q) begin
      assume (!u_tag.u_init.busy_q && port_walk == '0);
      assume (u_data.u_stage.init_done_q);

      for (int unsigned skew = 0; skew < NumSkews; skew++) begin
        for (int unsigned set = 0; set < Sets; set++) begin
          for (int unsigned way = 0; way < Ways; way++) begin
            cb_tag_entry_t tag;
            tag = entry[skew][set][way];
            if (tag.valid) begin
              assume (slice_of(tag.line) == '0);
              assume (32'(tag.fwd[LineIdxW-1:LineInClusterW]) < Clusters);
              assume (32'(tag.fwd[LineInClusterW-1:0]) < Lines);
              assume (rptr[tag.fwd[LineInClusterW+:ClusterW]][tag.fwd[OffsetW-1:0]].valid);
              assume (rptr[tag.fwd[LineInClusterW+:ClusterW]][tag.fwd[OffsetW-1:0]].loc ==
                      cb_tag_loc_t'{skew: 1'(skew), set: set_t'(set), way: way_t'(way)});
              for (int unsigned other_skew = 0; other_skew < NumSkews; other_skew++) begin
                for (int unsigned other_set = 0; other_set < Sets; other_set++) begin
                  for (int unsigned other_way = 0; other_way < Ways; other_way++) begin
                    if ((other_skew * Sets + other_set) * Ways + other_way >
                        (skew * Sets + set) * Ways + way) begin
                      assume (!entry[other_skew][other_set][other_way].valid ||
                              entry[other_skew][other_set][other_way].line != tag.line);
                    end
                  end
                end
              end
            end
          end
        end
      end

      for (int unsigned cluster = 0; cluster < Clusters; cluster++) begin
        for (int unsigned line = 0; line < Lines; line++) begin
          cb_rptr_t pointer;
          pointer = rptr[cluster][line];
          assume (free[cluster][line] == !pointer.valid);
          if (pointer.valid) begin
            assume (32'(pointer.loc.set) < Sets && 32'(pointer.loc.way) < Ways);
            assume (entry[pointer.loc.skew][pointer.loc.set][pointer.loc.way].valid);
            assume (entry[pointer.loc.skew][pointer.loc.set][pointer.loc.way].fwd ==
                    line_idx_t'((cluster << LineInClusterW) | line));
          end
        end
      end

      for (int unsigned part = 0; part < NumParts; part++) begin
        int unsigned held;
        held = 0;
        for (int unsigned cluster = 0; cluster < Clusters; cluster++) begin
          for (int unsigned line = 0; line < Lines; line++) begin
            if (cfg_i.part[part].clusters[cluster] && rptr[cluster][line].valid) held++;
          end
        end
        assume (32'(occupancy[part]) == held);
      end

      // Lines are installed only in owned clusters.
      for (int unsigned cluster = 0; cluster < Clusters; cluster++) begin
        logic owned;
        owned = 1'b0;
        for (int unsigned part = 0; part < NumParts; part++) begin
          owned |= cfg_i.part[part].clusters[cluster];
        end
        for (int unsigned line = 0; line < Lines; line++) begin
          assume (owned || !rptr[cluster][line].valid);
        end
      end
    end
  end

endmodule

bind cb_slice warm_taps #(
    .Cfg(Cfg)
) u_warm_taps (
    .clk_i(clk_i),
    .cfg_i(cfg_i)
);
