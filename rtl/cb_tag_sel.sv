// Way compare, load-aware install placement and SAE victim of one op.
module cb_tag_sel
  import cb_pkg::*;
#(
    parameter int unsigned BaseWays = 8,
    parameter int unsigned ReserveWays = 6,
    localparam int unsigned Ways = BaseWays + ReserveWays,
    localparam int unsigned CountWidth = $clog2(Ways + 1),
    localparam int unsigned CandWidth = $clog2(NumSkews * Ways + 1),
    localparam int unsigned WayIndexWidth = $clog2(Ways)
) (
    input  cb_tag_entry_t [NumSkews-1:0][Ways-1:0] entry_i,
    input  logic          [NumSkews-1:0][Ways-1:0] uncorr_i,
    input  line_addr_t                             line_i,
    input  logic                                   epoch_i,
    input  logic          [      WayW:0]           usable_i,       // ways in use for new tags
    input  logic          [    Ways-1:0]           usable_mask_i,
    input  logic                                   tie_i,
    input  logic          [CandWidth-1:0]          victim_i,       // SAE candidate of the draw
    output logic          [NumSkews-1:0][Ways-1:0] match_o,
    output logic                                   hit_o,
    output logic                                   hit_skew_o,
    output way_t                                   hit_way_o,
    output line_idx_t                              hit_line_o,
    output logic                                   ins_skew_o,
    output way_t                                   ins_way_o,
    output logic                                   sae_o,
    output line_addr_t                             sae_line_o,
    output line_idx_t                              sae_dline_o
);

  // COMPARE
  always_comb begin
    for (int unsigned skew = 0; skew < NumSkews; skew++) begin
      for (int unsigned way = 0; way < Ways; way++) begin
        match_o[skew][way] = entry_i[skew][way].valid && !uncorr_i[skew][way] &&
            entry_i[skew][way].epoch == epoch_i && entry_i[skew][way].line == line_i;
      end
    end
  end

  always_comb begin
    hit_o      = 1'b0;
    hit_skew_o = 1'b0;
    hit_way_o  = '0;
    hit_line_o = '0;
    for (int unsigned skew = 0; skew < NumSkews; skew++) begin
      for (int unsigned way = 0; way < Ways; way++) begin
        if (match_o[skew][way]) begin
          hit_o      = 1'b1;
          hit_skew_o = skew[0];
          hit_way_o  = WayW'(way);
          hit_line_o = entry_i[skew][way].fwd;
        end
      end
    end
  end

  // USABLE WAYS
  logic [  WayW:0] usable;
  logic [Ways-1:0] usable_mask;

  assign usable      = usable_i;
  assign usable_mask = usable_mask_i;

  // FREE WAYS
  // An uncorrectable entry counts as free, so an install scrubs it.
  logic [NumSkews-1:0][Ways-1:0] free;
  logic [NumSkews-1:0][CountWidth-1:0] free_count;
  logic [NumSkews-1:0][WayW-1:0] first_free;

  always_comb begin
    for (int unsigned skew = 0; skew < NumSkews; skew++) begin
      for (int unsigned way = 0; way < Ways; way++) begin
        free[skew][way] = usable_mask[way] && (!entry_i[skew][way].valid || uncorr_i[skew][way]);
      end
      free_count[skew] = CountWidth'($countones(free[skew]));
      first_free[skew] = '0;
      for (int way = Ways - 1; way >= 0; way--) begin
        if (free[skew][way]) first_free[skew] = WayW'(way);
      end
    end
  end

  // SKEW CHOICE
  logic place_skew;

  always_comb begin
    if (free_count[0] > free_count[1]) begin
      place_skew = 1'b0;
    end else if (free_count[1] > free_count[0]) begin
      place_skew = 1'b1;
    end else begin
      place_skew = tie_i;
    end
  end

  // SAE VICTIM
  // The candidates of both skews are numbered skew 0 first.
  logic [CandWidth-1:0] victim;
  logic victim_skew;
  way_t victim_way;

  assign victim = victim_i;
  assign victim_skew = (victim >= CandWidth'(usable));
  assign victim_way = victim_skew ? WayW'(victim - CandWidth'(usable)) : WayW'(victim);

  always_comb begin
    sae_line_o  = '0;
    sae_dline_o = '0;
    for (int unsigned way = 0; way < Ways; way++) begin
      if (victim_way == WayW'(way)) begin
        sae_line_o  = entry_i[victim_skew][way].line;
        sae_dline_o = entry_i[victim_skew][way].fwd;
      end
    end
  end

  // RESULT
  assign sae_o = (free_count[0] == '0) && (free_count[1] == '0);
  assign ins_skew_o = sae_o ? victim_skew : place_skew;
  assign ins_way_o = sae_o ? victim_way : first_free[place_skew];

  // ASSERTIONS
  always_comb begin
    assert final (sae_o || free[ins_skew_o][WayIndexWidth'(ins_way_o)]);
  end

endmodule
