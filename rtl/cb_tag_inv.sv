// Tag invalidation for cb_data: read, check against posted writes, answer.
module cb_tag_inv
  import cb_pkg::*;
#(
    parameter cb_cfg_t Cfg = CbCfgFull,
    localparam int unsigned Ways = Cfg.BaseWays + Cfg.ReserveWays,
    localparam int unsigned Banks = Cfg.TagBanks,
    localparam int unsigned CodeWidth = $bits(
        cb_tag_entry_t
    ) + secded_check_width(
        $bits(cb_tag_entry_t)
    )
) (
    input logic clk_i,
    input logic rst_ni,
    input logic init_busy_i,
    input cb_tinv_req_t tinv_req_i,
    output cb_tinv_rsp_t tinv_rsp_o,
    output logic read_o,
    output logic pending_o,  // read last cycle
    output cb_tag_loc_t pending_loc_o,
    output logic write_o,  // clear the entry
    output logic corr_o,  // corrected last cycle
    input logic [NumSkews-1:0][Banks-1:0][Ways-1:0][CodeWidth-1:0] rdata_i,
    // youngest posted write to the same location
    input logic find_hit_i,
    input cb_tag_entry_t find_entry_i
);

  // RESET
  logic rst_n;

  cb_rst_stage u_rst_stage (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  localparam int unsigned EntryWidth = $bits(cb_tag_entry_t);
  localparam int unsigned BankWidth = $clog2(Banks);
  localparam int unsigned WayIndexWidth = $clog2(Ways);

  // READ
  logic tinv_read;
  cb_tinv_req_t tinv_q;

  assign tinv_read = tinv_req_i.valid && !init_busy_i;
  assign read_o = tinv_read;
  assign pending_o = tinv_q.valid;
  assign pending_loc_o = tinv_q.loc;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      tinv_q <= '0;
    end else begin
      tinv_q.valid <= tinv_read;
      if (tinv_read) begin
        tinv_q.loc        <= tinv_req_i.loc;
        tinv_q.line       <= tinv_req_i.line;
        tinv_q.force_inv  <= tinv_req_i.force_inv;
        tinv_q.check_addr <= tinv_req_i.check_addr;
        tinv_q.addr       <= tinv_req_i.addr;
        tinv_q.keep       <= tinv_req_i.keep;
      end
    end
  end

  // CODE SELECT
  // Bank and way are kept one-hot, so the code is picked without a decode.
  // Decoder inputs stay zero while unused, which also keeps unknown RAM
  // outputs out of simulation before the first read.
  logic [NumSkews-1:0][Banks-1:0] tinv_bank_q;
  logic [Ways-1:0] tinv_way_q;
  logic [CodeWidth-1:0] tinv_code;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      tinv_bank_q <= '0;
      tinv_way_q  <= '0;
    end else begin
      tinv_bank_q <= '0;
      tinv_way_q  <= '0;
      if (tinv_read) begin
        tinv_bank_q[tinv_req_i.loc.skew][tinv_req_i.loc.set[BankWidth-1:0]] <= 1'b1;
        tinv_way_q[WayIndexWidth'(tinv_req_i.loc.way)] <= 1'b1;
      end
    end
  end

  always_comb begin
    tinv_code = '0;
    for (int unsigned skew = 0; skew < NumSkews; skew++) begin
      for (int unsigned bank = 0; bank < Banks; bank++) begin
        for (int unsigned way = 0; way < Ways; way++) begin
          if (tinv_bank_q[skew][bank] && tinv_way_q[way]) begin
            tinv_code = tinv_code | rdata_i[skew][bank][way];
          end
        end
      end
    end
  end

  // CHECK
  // A posted write to the same location is newer than the RAM, so it is used
  // instead. Writes posted in the same cycle as this one come after it.
  cb_tag_entry_t tinv_ram_entry;
  logic tinv_ram_corr;
  logic tinv_ram_uncorr;
  cb_tag_entry_t tinv_entry;
  logic tinv_uncorr;
  logic tinv_corr;
  logic tinv_match;

  cb_secded_dec #(
      .DataWidth(EntryWidth)
  ) u_tinv_dec (
      .code_i         (tinv_code),
      .data_o         (tinv_ram_entry),
      .corrected_o    (tinv_ram_corr),
      .uncorrectable_o(tinv_ram_uncorr)
  );

  assign tinv_entry = find_hit_i ? find_entry_i : tinv_ram_entry;
  assign tinv_uncorr = !find_hit_i && tinv_ram_uncorr;
  assign tinv_corr = !find_hit_i && tinv_ram_corr;
  assign tinv_match = !tinv_uncorr && tinv_entry.valid && tinv_entry.fwd == tinv_q.line &&
      (!tinv_q.check_addr || tinv_entry.line == tinv_q.addr);
  assign write_o = tinv_q.valid && !tinv_q.keep &&
      (tinv_uncorr || (tinv_entry.valid && (tinv_match || tinv_q.force_inv)));

  // ANSWER
  cb_tinv_rsp_t tinv_rsp_q;
  logic tinv_corr_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      tinv_rsp_q  <= '0;
      tinv_corr_q <= 1'b0;
    end else begin
      tinv_rsp_q.valid <= tinv_q.valid;
      tinv_corr_q      <= tinv_q.valid && tinv_corr;
      if (tinv_q.valid) begin
        tinv_rsp_q.entry  <= tinv_entry;
        tinv_rsp_q.uncorr <= tinv_uncorr;
        tinv_rsp_q.match  <= tinv_match;
      end
    end
  end

  assign tinv_rsp_o = tinv_rsp_q;
  assign corr_o = tinv_corr_q;

  // ASSERTIONS
  tinv_after_init_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) tinv_req_i.valid |-> !init_busy_i);

  tinv_location_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      tinv_req_i.valid |-> 32'(tinv_req_i.loc.way) < Ways &&
      32'(tinv_req_i.loc.set) < Cfg.TagSets);

  tinv_answer_latency_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) tinv_read |-> ##2 tinv_rsp_o.valid);

endmodule
