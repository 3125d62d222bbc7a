// Same-ID order of the R and B channels of one upstream port.
module port_order_check
  import cb_pkg::*;
#(
    parameter int unsigned IdBits = UpIdW,  // ID bits that can differ
    parameter bit CheckLines = 1'b0  // R data carries the line, B the parity of its lines
) (
    input logic       clk_i,
    input logic       rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    // Only the handshakes, IDs, lengths and addresses are read.
    input cb_up_req_t axi_req_i,
    input cb_up_rsp_t axi_rsp_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic       arm_i
);

  localparam int unsigned Ids = 1 << IdBits;
  localparam int unsigned OpenW = 8;

  typedef logic [IdBits-1:0] watch_id_t;
  typedef logic [OpenW-1:0] open_t;

  // HANDSHAKES
  logic      ar_fire;
  logic      r_fire;
  logic      r_end;
  logic      aw_fire;
  logic      b_fire;
  watch_id_t ar_id;
  watch_id_t r_id;
  watch_id_t aw_id;
  watch_id_t b_id;

  assign ar_fire = axi_req_i.ar_valid && axi_rsp_i.ar_ready;
  assign r_fire  = axi_rsp_i.r_valid && axi_req_i.r_ready;
  assign r_end   = r_fire && axi_rsp_i.r.last;
  assign aw_fire = axi_req_i.aw_valid && axi_rsp_i.aw_ready;
  assign b_fire  = axi_rsp_i.b_valid && axi_req_i.b_ready;
  assign ar_id   = watch_id_t'(axi_req_i.ar.id);
  assign r_id    = watch_id_t'(axi_rsp_i.r.id);
  assign aw_id   = watch_id_t'(axi_req_i.aw.id);
  assign b_id    = watch_id_t'(axi_rsp_i.b.id);

  // OPEN BURSTS PER ID
  open_t [Ids-1:0] rd_open_q;
  open_t [Ids-1:0] wr_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_open_q <= '0;
      wr_open_q <= '0;
    end else begin
      for (int unsigned id = 0; id < Ids; id++) begin
        rd_open_q[id] <= rd_open_q[id] + open_t'(ar_fire && (ar_id == watch_id_t'(id))) -
            open_t'(r_end && (r_id == watch_id_t'(id)));
        wr_open_q[id] <= wr_open_q[id] + open_t'(aw_fire && (aw_id == watch_id_t'(id))) -
            open_t'(b_fire && (b_id == watch_id_t'(id)));
      end
    end
  end

  // WATCHED READ BURST
  // A burst is watched from its AR. Bursts of its ID that were open before
  // it must end first, and its own beats then come with RLAST on beat LEN.
  logic       rd_watch_q;
  watch_id_t  rd_id_q;
  open_t      rd_ahead_q;
  logic [7:0] rd_len_q;
  logic [7:0] rd_beat_q;
  line_addr_t rd_line_q;
  logic       rd_mine;
  logic       rd_start;

  assign rd_mine  = rd_watch_q && r_fire && (r_id == rd_id_q) && (rd_ahead_q == '0);
  assign rd_start = arm_i && ar_fire && (!rd_watch_q || (rd_mine && axi_rsp_i.r.last));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_watch_q <= 1'b0;
      rd_id_q    <= '0;
      rd_ahead_q <= '0;
      rd_len_q   <= '0;
      rd_beat_q  <= '0;
      rd_line_q  <= '0;
    end else if (rd_start) begin
      rd_watch_q <= 1'b1;
      rd_id_q    <= ar_id;
      rd_ahead_q <= rd_open_q[ar_id] - open_t'(r_end && (r_id == ar_id));
      rd_len_q   <= axi_req_i.ar.len;
      rd_beat_q  <= '0;
      rd_line_q  <= axi_req_i.ar.addr[AddrW-1:LineOffW];
    end else if (rd_watch_q && r_fire && (r_id == rd_id_q)) begin
      if (rd_ahead_q != '0) begin
        rd_ahead_q <= rd_ahead_q - open_t'(axi_rsp_i.r.last);
      end else begin
        rd_watch_q <= !axi_rsp_i.r.last;
        rd_beat_q  <= rd_beat_q + 1'b1;
      end
    end
  end

  // WATCHED WRITE BURST
  logic       wr_watch_q;
  watch_id_t  wr_id_q;
  open_t      wr_ahead_q;
  logic [7:0] wr_len_q;
  logic       wr_odd_q;  // first line address is odd
  logic       wr_mine;
  logic       wr_start;

  assign wr_mine  = wr_watch_q && b_fire && (b_id == wr_id_q) && (wr_ahead_q == '0);
  assign wr_start = arm_i && aw_fire && (!wr_watch_q || wr_mine);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_watch_q <= 1'b0;
      wr_id_q    <= '0;
      wr_ahead_q <= '0;
      wr_len_q   <= '0;
      wr_odd_q   <= 1'b0;
    end else if (wr_start) begin
      wr_watch_q <= 1'b1;
      wr_id_q    <= aw_id;
      wr_ahead_q <= wr_open_q[aw_id] - open_t'(b_fire && (b_id == aw_id));
      wr_len_q   <= axi_req_i.aw.len;
      wr_odd_q   <= axi_req_i.aw.addr[LineOffW];
    end else if (wr_watch_q && b_fire && (b_id == wr_id_q)) begin
      if (wr_ahead_q != '0) begin
        wr_ahead_q <= wr_ahead_q - 1'b1;
      end else begin
        wr_watch_q <= 1'b0;
      end
    end
  end

  // EXPECTED PAYLOAD
  // With CheckLines set, the slice model answers a read line with its line
  // address as data and a write line with SLVERR when the line address is odd.
  logic       rd_data_ok;
  logic [1:0] wr_resp;
  logic       wr_resp_ok;

  assign rd_data_ok = !CheckLines || (axi_rsp_i.r.resp != RespOkay) ||
      (axi_rsp_i.r.data[LineAddrW-1:0] == (rd_line_q + LineAddrW'(rd_beat_q)));
  assign wr_resp = (wr_odd_q || (wr_len_q != '0)) ? RespSlvErr : RespOkay;
  assign wr_resp_ok = !CheckLines || (axi_rsp_i.b.resp == wr_resp);

  // PROPERTIES
  r_has_open_burst_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !r_fire || (rd_open_q[r_id] != '0));

  b_has_open_burst_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !b_fire || (wr_open_q[b_id] != '0));

  r_last_on_len_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !rd_mine || (axi_rsp_i.r.last == (rd_beat_q == rd_len_q)));

  r_line_in_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !rd_mine || rd_data_ok);

  b_resp_of_burst_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !wr_mine || wr_resp_ok);

endmodule
