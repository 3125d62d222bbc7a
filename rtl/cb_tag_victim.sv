// System draws held for SAEs, the ways in use and the next SAE candidate.
module cb_tag_victim
  import cb_pkg::*;
#(
    parameter cb_cfg_t Cfg = CbCfgFull,
    localparam int unsigned Ways = Cfg.BaseWays + Cfg.ReserveWays,
    localparam int unsigned CandWidth = $clog2(NumSkews * Ways + 1)
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     hold_back_i,
    // system stream
    input  logic                     sys_avail_i,
    input  rand_t                    sys_draw_i,
    output logic                     sys_pop_o,
    input  logic                     rand_switch_i,  // the random key changed
    // installs that hold a reservation
    // verilator lint_off UNUSEDSIGNAL
    // Only valid and kind are read.
    input  cb_pipe_t                 head_i,         // at the buffer's head
    input  cb_pipe_t                 t1_i,
    input  cb_pipe_t                 t2_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                     head_take_i,    // T1 takes the head
    input  logic                     draw_pop_i,     // an SAE leaves T2
    output logic                     draw_short_o,
    // ways in use
    input  logic     [     WayW-1:0] rsv_ways_i,
    output logic     [       WayW:0] usable_o,
    output logic     [     Ways-1:0] usable_mask_o,
    output logic     [CandWidth-1:0] candidate_o
);

  // RESET
  logic rst_n;

  cb_rst_stage u_rst_stage (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // Three draws cover the installs in T1, T2 and at the head, and the fourth
  // lets the store refill while they are held.
  localparam int unsigned DrawDepth = 4;
  localparam int unsigned DrawCountWidth = $clog2(DrawDepth + 1);

  logic head_install_i;
  logic t1_install_i;
  logic t2_install_i;

  assign head_install_i = head_i.valid && head_i.op.kind == OpInstall;
  assign t1_install_i   = t1_i.valid && t1_i.op.kind == OpInstall;
  assign t2_install_i   = t2_i.valid && t2_i.op.kind == OpInstall;

  // DRAW STORE
  // Prefetched draws sit in a shift store with the head in entry 0. A key
  // switch keeps only the draws owed to the installs that T1 and T2 will hold
  // next, so every later SAE uses a draw of the new key.
  logic draw_full;
  logic draw_empty;
  logic [DrawCountWidth-1:0] draw_count_q;
  rand_t [DrawDepth-1:0] draw_q;
  logic [DrawCountWidth-1:0] draw_keep;  // without the head
  logic [DrawCountWidth-1:0] draw_keep_head;
  logic [DrawCountWidth-1:0] draw_left;  // after this cycle's SAE
  logic [DrawCountWidth-1:0] draw_base;
  logic [DrawCountWidth-1:0] draw_base_head;
  logic [DrawCountWidth-1:0] installs_ahead;

  assign draw_full = draw_count_q == DrawCountWidth'(DrawDepth);
  assign draw_empty = draw_count_q == '0;
  assign sys_pop_o = sys_avail_i && !draw_full && !rand_switch_i;

  assign installs_ahead = DrawCountWidth'(t1_install_i) + DrawCountWidth'(t2_install_i);
  assign draw_keep = DrawCountWidth'(t1_install_i) + DrawCountWidth'(hold_back_i && t2_install_i);
  assign draw_keep_head = draw_keep + DrawCountWidth'(head_install_i);

  // No draw is popped in a switch cycle, so the store is written at draw_left
  // and the switch trims only the count. The head's advance comes late from
  // the conflict, so the count is formed for both outcomes and it picks one.
  assign draw_left = draw_count_q - DrawCountWidth'(draw_pop_i);

  always_comb begin
    draw_base = draw_left;
    draw_base_head = draw_left;
    if (rand_switch_i && draw_left > draw_keep) draw_base = draw_keep;
    if (rand_switch_i && draw_left > draw_keep_head) draw_base_head = draw_keep_head;
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      draw_count_q <= '0;
    end else if (head_take_i) begin
      draw_count_q <= draw_base_head + DrawCountWidth'(sys_pop_o);
    end else begin
      draw_count_q <= draw_base + DrawCountWidth'(sys_pop_o);
    end
  end

  always_ff @(posedge clk_i) begin
    if (draw_pop_i) begin
      for (int unsigned entry = 0; entry + 1 < DrawDepth; entry++) begin
        draw_q[entry] <= draw_q[entry+1];
      end
    end
    if (sys_pop_o) draw_q[draw_left[DrawCountWidth-2:0]] <= sys_draw_i;
  end

  // RESERVATION
  // An install leaves the buffer only while the store holds a draw for it and
  // for every install in T1 and T2. Both counts are flops.
  assign draw_short_o = head_install_i && (draw_count_q <= installs_ahead);

  // WAYS IN USE
  // RSV_WAYS comes across the die from the register block, so it is decoded
  // and registered here, off the free-way counts.
  logic [  WayW:0] reserve_used;
  logic [  WayW:0] usable_d;
  logic [  WayW:0] usable_q;
  logic [Ways-1:0] usable_mask_q;

  assign reserve_used = (32'(rsv_ways_i) > Cfg.ReserveWays) ?
      (WayW + 1)'(Cfg.ReserveWays) : (WayW + 1)'(rsv_ways_i);
  assign usable_d = (WayW + 1)'(Cfg.BaseWays) + reserve_used;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      usable_q      <= (WayW + 1)'(Ways);
      usable_mask_q <= '1;
    end else begin
      usable_q <= usable_d;
      for (int unsigned way = 0; way < Ways; way++) begin
        usable_mask_q[way] <= (WayW + 1)'(way) < usable_d;
      end
    end
  end

  assign usable_o = usable_q;
  assign usable_mask_o = usable_mask_q;

  // SAE CANDIDATE
  // Multiply-shift maps the head draw onto the 2W candidates. It is worked out
  // a cycle ahead for each draw that can be the next head, and for every
  // number of ways in use, so the multiplies are by constants and stay out of
  // T3.
  localparam int unsigned WayChoices = Cfg.ReserveWays + 1;
  localparam int unsigned ScaledWidth = RandW + CandWidth;

  typedef logic [ScaledWidth-1:0] scaled_t;
  typedef logic [WayChoices-1:0][CandWidth-1:0] candidate_choices_t;

  // The shifted copies of the draw are added in carry-save form and the last
  // carries are resolved by a prefix tree. Synthesis builds a plain sum of
  // this width as a ripple carry, which does not fit in the cycle.
  function automatic logic [CandWidth-1:0] scaled_top(rand_t draw, int unsigned factor);
    scaled_t sum;
    scaled_t carry;
    scaled_t term;
    scaled_t generate_bits;
    scaled_t propagate_bits;
    sum   = '0;
    carry = '0;
    for (int unsigned shift = 0; shift < CandWidth; shift++) begin
      if (((factor >> shift) & 1) != 0) begin
        term  = scaled_t'(draw) << shift;
        {sum, carry} = {sum ^ carry ^ term, ((sum & carry) | (sum & term) | (carry & term)) << 1};
      end
    end

    generate_bits  = sum & carry;
    propagate_bits = sum ^ carry;
    for (int unsigned span = 1; span < ScaledWidth; span = span * 2) begin
      for (int index = ScaledWidth - 1; index >= int'(span); index--) begin
        generate_bits[index]  = generate_bits[index] |
            (propagate_bits[index] & generate_bits[index-int'(span)]);
        propagate_bits[index] = propagate_bits[index] & propagate_bits[index-int'(span)];
      end
    end
    return CandWidth'(((sum ^ carry) ^ (generate_bits << 1)) >> RandW);
  endfunction

  function automatic candidate_choices_t candidates_of(rand_t draw);
    for (int unsigned choice = 0; choice < WayChoices; choice++) begin
      candidates_of[choice] = scaled_top(draw, 2 * (Cfg.BaseWays + choice));
    end
  endfunction

  // The SAE pop arrives late from T2. The candidates are registered for both
  // outcomes and every number of ways, and the registered pop and ways in use
  // pick one in the next cycle. Neither then reaches the multiplies, which
  // synthesis would otherwise share behind a select.
  candidate_choices_t   candidate_sys;
  candidate_choices_t   candidate_head;
  candidate_choices_t   candidate_next;
  candidate_choices_t   candidate_stay_q;  // no SAE left T2
  candidate_choices_t   candidate_pop_q;  // an SAE took the head draw
  logic                 draw_popped_q;
  logic [WayW:0]        ways_choice;

  assign candidate_sys  = candidates_of(sys_draw_i);
  assign candidate_head = candidates_of(draw_q[0]);
  assign candidate_next = candidates_of(draw_q[1]);

  always_ff @(posedge clk_i) begin
    candidate_stay_q <= (sys_pop_o && draw_empty) ? candidate_sys : candidate_head;
    candidate_pop_q  <= (sys_pop_o && draw_count_q <= DrawCountWidth'(1)) ? candidate_sys : candidate_next;
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      draw_popped_q <= 1'b0;
    end else begin
      draw_popped_q <= draw_pop_i;
    end
  end

  assign ways_choice = usable_q - (WayW + 1)'(Cfg.BaseWays);
  assign candidate_o = draw_popped_q ? candidate_pop_q[ways_choice] : candidate_stay_q[ways_choice];

  // ASSERTIONS
  sae_has_draw_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) draw_pop_i |-> !draw_empty);

  draws_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) 32'(draw_count_q) <= DrawDepth);

  sys_pop_when_available_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) sys_pop_o |-> sys_avail_i);

  reserved_install_advances_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      head_install_i && head_take_i |-> draw_count_q > installs_ahead);

  usable_ways_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      32'(usable_q) >= Cfg.BaseWays && 32'(usable_q) <= Ways &&
      usable_mask_q == Ways'((32'd1 << usable_q) - 1));

endmodule
