// Port select of one tag bank: init walk, invalidation read, posted write, lookup.
module cb_tag_port
  import cb_pkg::*;
#(
    parameter cb_cfg_t Cfg = CbCfgFull,
    parameter int unsigned Skew = 0,
    parameter int unsigned Bank = 0,
    localparam int unsigned Ways = Cfg.BaseWays + Cfg.ReserveWays,
    localparam int unsigned RowWidth = $clog2(Cfg.TagSets / Cfg.TagBanks),
    localparam int unsigned CodeWidth = $bits(
        cb_tag_entry_t
    ) + secded_check_width(
        $bits(cb_tag_entry_t)
    ),
    localparam int unsigned Groups = 2
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        tinv_read_i,
    input  cb_tag_loc_t                 tinv_loc_i,
    input  logic                        head_valid_i,   // posted write at the buffer head
    input  cb_tag_loc_t                 head_loc_i,
    input  logic                        wbuf_pop_i,
    input  logic                        bank_try_i,
    input  logic                        bank_access_i,
    input  logic        [   Groups-1:0] probe_read_i,   // this skew's probes
    input  set_t        [   Groups-1:0] probe_set_i,
    input  logic        [CodeWidth-1:0] write_code_i,
    output logic                        req_o,
    output logic                        we_o,
    output logic        [     Ways-1:0] way_en_o,
    output logic        [ RowWidth-1:0] row_o,
    output logic        [CodeWidth-1:0] wdata_o
);

  // RESET
  logic rst_n;

  cb_rst_stage u_rst_stage (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  localparam int unsigned Rows = Cfg.TagSets / Cfg.TagBanks;
  localparam int unsigned BankWidth = $clog2(Cfg.TagBanks);
  localparam int unsigned GroupOld = 0;
  localparam int unsigned GroupNew = 1;

  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [RowWidth-1:0] row_of(set_t set);
    return RowWidth'(set >> BankWidth);
  endfunction

  function automatic logic [BankWidth-1:0] bank_of(set_t set);
    return set[BankWidth-1:0];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // INIT WALK
  // Every bank walks its rows from its own copy of the walk register, in step
  // with cb_tag_init, so that no single register drives the enables of every
  // tag RAM.
  logic init_busy_q;
  logic [RowWidth-1:0] init_row_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      init_busy_q <= 1'b1;
      init_row_q  <= '0;
    end else if (init_busy_q) begin
      init_row_q <= init_row_q + 1'b1;
      if (init_row_q == RowWidth'(Rows - 1)) begin
        init_busy_q <= 1'b0;
      end
    end
  end

  // USERS
  logic tinv_here;
  logic head_here;
  logic drain_here;
  logic read_old;
  logic read_new;
  logic read_here;

  assign tinv_here = tinv_read_i && tinv_loc_i.skew == 1'(Skew) && bank_of(
      tinv_loc_i.set
  ) == BankWidth'(Bank);
  assign head_here = head_valid_i && head_loc_i.skew == 1'(Skew) && bank_of(
      head_loc_i.set
  ) == BankWidth'(Bank);
  assign drain_here = head_here && !tinv_here;

  assign read_old = bank_try_i && probe_read_i[GroupOld] && bank_of(
      probe_set_i[GroupOld]
  ) == BankWidth'(Bank);
  assign read_new = bank_try_i && probe_read_i[GroupNew] && bank_of(
      probe_set_i[GroupNew]
  ) == BankWidth'(Bank);
  assign read_here = read_old || read_new;

  // SELECT
  // The invalidation arrives late in the cycle, so it is the last select
  // before the RAM. The init walk never meets one.
  logic other_req;
  logic other_we;
  logic [Ways-1:0] other_way_en;
  logic [RowWidth-1:0] other_row;

  always_comb begin
    other_req    = 1'b0;
    other_we     = 1'b0;
    other_way_en = '0;
    other_row    = read_old ? row_of(probe_set_i[GroupOld]) : row_of(probe_set_i[GroupNew]);
    if (init_busy_q) begin
      other_req    = 1'b1;
      other_we     = 1'b1;
      other_way_en = '1;
      other_row    = init_row_q;
    end else if (head_here) begin
      other_req    = 1'b1;
      other_we     = 1'b1;
      other_way_en = Ways'(1) << head_loc_i.way;
      other_row    = row_of(head_loc_i.set);
    end else if (read_here) begin
      other_req    = 1'b1;
      other_way_en = '1;
    end
  end

  assign req_o    = tinv_here || other_req;
  assign we_o     = !tinv_here && other_we;
  assign way_en_o = tinv_here ? Ways'(1) << tinv_loc_i.way : other_way_en;
  assign row_o    = tinv_here ? row_of(tinv_loc_i.set) : other_row;

  // WRITE DATA
  // The walk writes the code of an empty entry, which is all zeros. It is
  // forced here from the bank's own walk register, so that the write code of
  // cb_tag_post drives one select per bank rather than every RAM input.
  assign wdata_o  = init_busy_q ? '0 : write_code_i;

  // ASSERTIONS
  access_names_ways_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) req_o |-> way_en_o != '0);

  write_one_or_all_ways_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) req_o && we_o |-> $onehot(
      way_en_o
  ) || (&way_en_o));

  drain_when_popped_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) drain_here == (wbuf_pop_i && head_here));

  one_access_per_bank_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) $onehot0(
      {tinv_here, drain_here, read_here && bank_access_i}
  ) && !(init_busy_q && (tinv_here || read_here)));

endmodule
