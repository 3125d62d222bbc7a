// Posted tag writes: the lanes into the write buffer and its retirement.
module cb_tag_post
  import cb_pkg::*;
#(
    parameter int unsigned Depth = 32,
    parameter int unsigned Probes = 4,
    parameter int unsigned Banks = 16,
    localparam int unsigned CountWidth = $clog2(Depth + 1),
    localparam int unsigned CodeWidth = $bits(
        cb_tag_entry_t
    ) + secded_check_width(
        $bits(cb_tag_entry_t)
    )
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           hold_back_i,
    input  logic                           init_busy_i,
    input  logic                           epoch_i,
    // invalidation
    input  logic                           tinv_read_i,
    input  cb_tag_loc_t                    tinv_read_loc_i,  // searched, answered next cycle
    input  logic                           tinv_write_i,
    input  cb_tag_loc_t                    tinv_loc_i,       // location read last cycle
    output logic                           find_hit_o,
    output cb_tag_entry_t                  find_entry_o,
    // verilator lint_off UNUSEDSIGNAL
    // Only a relocation's act, SAE flag, locations, line and data line are used.
    input  cb_pipe_t                       k_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic                           reloc_sae_o,
    // verilator lint_off UNUSEDSIGNAL
    // Only an install's placement, line and data line are used.
    input  cb_pipe_t                       t3_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                           t3_epoch_i,
    // retirement
    output logic                           head_valid_o,
    output cb_tag_loc_t                    head_loc_o,
    output logic                           pop_o,
    output logic          [CountWidth-1:0] count_o,
    output logic          [ CodeWidth-1:0] write_code_o,
    // lookups
    input  logic          [    Probes-1:0] probe_skew_i,
    input  set_t          [    Probes-1:0] probe_set_i,
    output logic          [    Probes-1:0] probe_hit_o
);

  // RESET
  logic rst_n;

  cb_rst_stage u_rst_stage (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  localparam int unsigned Lanes = 4;
  localparam int unsigned BankWidth = $clog2(Banks);
  localparam int unsigned EntryWidth = $bits(cb_tag_entry_t);

  // LANES
  // Lanes in age order: invalidations, the relocation leaving K (old entry
  // cleared, then the new one written), and the install leaving T3. A
  // relocation that stays in its own way writes both to one location, and the
  // younger wins.
  logic [Lanes-1:0] push;
  cb_tag_loc_t [Lanes-1:0] push_loc;
  cb_tag_entry_t [Lanes-1:0] push_entry;
  logic reloc_post;

  assign reloc_post = k_i.valid && k_i.act == ActReloc && !hold_back_i;
  assign reloc_sae_o = reloc_post && k_i.sae;

  assign push[0] = tinv_write_i;
  assign push_loc[0] = tinv_loc_i;
  assign push_entry[0] = '0;

  assign push[1] = reloc_post;
  assign push_loc[1] = k_i.op.tloc;
  assign push_entry[1] = '0;

  assign push[2] = reloc_post && !k_i.sae;
  assign push_loc[2] = k_i.ins_loc;
  assign push_entry[2] = '{valid: 1'b1, epoch: !epoch_i, line: k_i.op.line, fwd: k_i.op.dline};

  assign push[3] = t3_i.valid && t3_i.op.kind == OpInstall && t3_i.ins_valid && !hold_back_i;
  assign push_loc[3] = t3_i.ins_loc;
  assign push_entry[3] = '{
          valid: 1'b1,
          epoch: t3_epoch_i,
          line: t3_i.op.line,
          fwd: t3_i.op.dline
      };

  // BUFFER
  cb_tag_entry_t head_entry;
  logic head_valid;
  cb_tag_loc_t head_loc;

  cb_tag_wbuf #(
      .Depth (Depth),
      .Lanes (Lanes),
      .Probes(Probes)
  ) u_wbuf (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .push_i      (push),
      .push_loc_i  (push_loc),
      .push_entry_i(push_entry),
      .pop_i       (pop_o),
      .head_valid_o(head_valid),
      .head_loc_o  (head_loc),
      .head_entry_o(head_entry),
      .count_o     (count_o),
      .find_loc_i  (tinv_read_loc_i),
      .find_hit_o  (find_hit_o),
      .find_entry_o(find_entry_o),
      .probe_skew_i(probe_skew_i),
      .probe_set_i (probe_set_i),
      .probe_hit_o (probe_hit_o)
  );

  assign head_valid_o = head_valid;
  assign head_loc_o = head_loc;

  // The head retires unless an invalidation reads its bank this cycle.
  assign pop_o = head_valid && !(tinv_read_i && tinv_read_loc_i.skew == head_loc.skew &&
      tinv_read_loc_i.set[BankWidth-1:0] == head_loc.set[BankWidth-1:0]);

  cb_secded_enc #(
      .DataWidth(EntryWidth)
  ) u_write_enc (
      .data_i(init_busy_i ? '0 : head_entry),
      .code_o(write_code_o)
  );

  // ASSERTIONS
  install_posts_outside_init_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) (|push) |-> !init_busy_i);

endmodule
