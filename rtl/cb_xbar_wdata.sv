// Write-data read of one slice: port select and SECDED check.
module cb_xbar_wdata
  import cb_pkg::*;
#(
    parameter cb_cfg_t Cfg = CbCfgFull,
    localparam int unsigned WbufSlotW = (Cfg.WdataSlots > 1) ? $clog2(Cfg.WdataSlots) : 1,
    localparam int unsigned WordW = DataW / WordsPerLine,
    localparam int unsigned WordCodeW = WordW + secded_check_width(WordW),
    localparam int unsigned LineCodeW = WordsPerLine * WordCodeW
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  cb_wd_rd_t                                wd_rd_i,
    input  logic      [ NumPorts-1:0][LineCodeW-1:0] wbuf_code_i,
    output logic      [ NumPorts-1:0]                wbuf_read_o,
    output logic      [WbufSlotW-1:0]                wbuf_read_slot_o,
    output line_t                                    wd_rd_data_o,
    output logic                                     wd_rd_uncorr_o,
    // check results, for the error reports
    output logic                                     corrected_o,
    output logic                                     uncorrectable_o,
    output port_id_t                                 read_port_o,
    output logic      [WbufSlotW-1:0]                read_slot_o
);

  port_id_t                    read_port_q;
  logic        [WbufSlotW-1:0] read_slot_q;
  logic                        read_q;
  logic        [LineCodeW-1:0] code;
  line_words_t                 word_corrected;
  line_words_t                 word_lost;

  // READ
  // Each slot RAM registers its own output, and the 4:1 select by the
  // registered port delivers the data at K.
  always_comb begin
    for (int unsigned port = 0; port < NumPorts; port++) begin
      wbuf_read_o[port] = wd_rd_i.valid && (wd_rd_i.port == port_id_t'(port));
    end
  end

  assign wbuf_read_slot_o = wd_rd_i.slot[WbufSlotW-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_port_q <= '0;
      read_slot_q <= '0;
      read_q      <= 1'b0;
    end else begin
      read_q <= wd_rd_i.valid;
      if (wd_rd_i.valid) begin
        read_port_q <= wd_rd_i.port;
        read_slot_q <= wd_rd_i.slot[WbufSlotW-1:0];
      end
    end
  end

  assign code = wbuf_code_i[read_port_q];

  // CHECK
  for (genvar word = 0; word < WordsPerLine; word++) begin : g_word
    cb_secded_dec #(
        .DataWidth(WordW)
    ) u_wd_dec (
        .code_i         (code[word*WordCodeW+:WordCodeW]),
        .data_o         (wd_rd_data_o[word*WordW+:WordW]),
        .corrected_o    (word_corrected[word]),
        .uncorrectable_o(word_lost[word])
    );
  end

  assign wd_rd_uncorr_o  = read_q && (|word_lost);
  assign corrected_o     = read_q && (|word_corrected);
  assign uncorrectable_o = wd_rd_uncorr_o;
  assign read_port_o     = read_port_q;
  assign read_slot_o     = read_slot_q;

  // ASSERTIONS
  if (WbufSlotW > WSlotW) begin : g_slot_width_check
    $error("cb_xbar_wdata: WdataSlots needs a wider write-slot field in cb_op_t");
  end

endmodule
