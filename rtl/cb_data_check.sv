// D2 SECDED check of the line and reverse pointer read at D1, with the D3 write forwarded over it.
module cb_data_check
  import cb_pkg::*;
#(
    localparam int unsigned WordW     = DataW / WordsPerLine,
    localparam int unsigned WordCodeW = WordW + secded_check_width(WordW),
    localparam int unsigned LineCodeW = WordCodeW * WordsPerLine,
    localparam int unsigned RptrW     = $bits(cb_rptr_t),
    localparam int unsigned RptrCodeW = RptrW + secded_check_width(RptrW)
) (
    input  logic     [   LineCodeW-1:0] data_code_i,
    input  logic     [   RptrCodeW-1:0] rptr_code_i,
    input  logic                        reads_data_i,
    input  logic                        reads_rptr_i,
    input  logic                        fwd_data_i,        // D3 writes this line
    input  line_t                       fwd_value_i,
    input  logic     [WordsPerLine-1:0] fwd_poison_i,
    input  logic                        fwd_rptr_i,        // D3 writes this reverse pointer
    input  cb_rptr_t                    fwd_rptr_value_i,
    output line_t                       data_o,
    output logic     [WordsPerLine-1:0] bad_o,
    output logic                        data_corr_o,
    output cb_rptr_t                    rptr_o,
    output logic                        rptr_bad_o,
    output logic                        rptr_corr_o
);

  // DECODE
  line_t                       data;
  logic     [WordsPerLine-1:0] word_corr;
  logic     [WordsPerLine-1:0] word_bad;
  cb_rptr_t                    rptr;
  logic                        rptr_corr;
  logic                        rptr_bad;

  for (genvar w = 0; w < WordsPerLine; w++) begin : g_decode
    cb_secded_dec #(
        .DataWidth(WordW)
    ) u_dec (
        .code_i         (data_code_i[w*WordCodeW+:WordCodeW]),
        .data_o         (data[w*WordW+:WordW]),
        .corrected_o    (word_corr[w]),
        .uncorrectable_o(word_bad[w])
    );
  end

  cb_secded_dec #(
      .DataWidth(RptrW)
  ) u_rptr_dec (
      .code_i         (rptr_code_i),
      .data_o         (rptr),
      .corrected_o    (rptr_corr),
      .uncorrectable_o(rptr_bad)
  );

  // FORWARD
  // The D3 write of the same line reaches the bank only at the end of this
  // cycle, so its value replaces what the bank returned.
  always_comb begin
    data_o      = '0;
    bad_o       = '0;
    data_corr_o = 1'b0;
    rptr_o      = '0;
    rptr_bad_o  = 1'b0;
    rptr_corr_o = 1'b0;
    if (fwd_data_i) begin
      data_o = fwd_value_i;
      bad_o  = fwd_poison_i;
    end else if (reads_data_i) begin
      data_o      = data;
      bad_o       = word_bad;
      data_corr_o = |word_corr;
    end
    if (fwd_rptr_i) begin
      rptr_o = fwd_rptr_value_i;
    end else if (reads_rptr_i) begin
      rptr_o      = rptr;
      rptr_bad_o  = rptr_bad;
      rptr_corr_o = rptr_corr;
    end
  end

  // ASSERTIONS
  always_comb begin
    assert final (!(data_corr_o && fwd_data_i));
    assert final (!(rptr_bad_o && fwd_rptr_i));
  end

endmodule
