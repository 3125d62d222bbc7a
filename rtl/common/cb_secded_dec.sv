// Hsiao SECDED decoder with single-bit correction.
module cb_secded_dec #(
    parameter  int unsigned DataWidth  = 64,
    localparam int unsigned CheckWidth = cb_pkg::secded_check_width(DataWidth),
    localparam int unsigned CodeWidth  = DataWidth + CheckWidth
) (
    input  logic [CodeWidth-1:0] code_i,
    output logic [DataWidth-1:0] data_o,
    output logic                 corrected_o,
    output logic                 uncorrectable_o
);

  // CHECK MATRIX
  // Must match cb_secded_enc.
  // This function runs only at elaboration, so it is left out of coverage.
  // verilator coverage_off
  function automatic logic [DataWidth-1:0][CheckWidth-1:0] columns();
    logic [DataWidth-1:0][CheckWidth-1:0] matrix;
    int unsigned column;
    matrix = '0;
    column = 0;
    for (int unsigned weight = 3; weight <= CheckWidth; weight += 2) begin
      for (int unsigned value = 0; value < (2 ** CheckWidth); value++) begin
        if ($countones(value) == weight && column < DataWidth) begin
          matrix[column] = CheckWidth'(value);
          column++;
        end
      end
    end
    return matrix;
  endfunction
  // verilator coverage_on

  localparam logic [DataWidth-1:0][CheckWidth-1:0] Column = columns();

  // SYNDROME
  logic [ DataWidth-1:0] data_in;
  logic [CheckWidth-1:0] check_in;
  logic [CheckWidth-1:0] syndrome;

  assign data_in  = code_i[DataWidth-1:0];
  assign check_in = code_i[CodeWidth-1:DataWidth];

  always_comb begin
    syndrome = check_in;
    for (int unsigned bit_index = 0; bit_index < DataWidth; bit_index++) begin
      syndrome ^= Column[bit_index] & {CheckWidth{data_in[bit_index]}};
    end
  end

  // CORRECTION
  logic [DataWidth-1:0] flip;
  logic                 check_bit_error;

  always_comb begin
    for (int unsigned bit_index = 0; bit_index < DataWidth; bit_index++) begin
      flip[bit_index] = (syndrome == Column[bit_index]);
    end
  end

  assign check_bit_error = ($countones(syndrome) == 1);

  assign data_o          = data_in ^ flip;
  assign corrected_o     = (|flip) || check_bit_error;
  assign uncorrectable_o = (|syndrome) && !corrected_o;

  // ASSERTIONS
  // A RAM word that was never written reads as unknown in simulation, and the
  // user of the decoder discards it.
  always_comb begin
    assert final ((^code_i) === 1'bx || !(corrected_o && uncorrectable_o));
    assert final ((^code_i) === 1'bx || $countones(flip) <= 1);
  end

endmodule
