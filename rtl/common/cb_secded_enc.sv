// Hsiao SECDED encoder, code word is {check, data}.
module cb_secded_enc #(
    parameter  int unsigned DataWidth  = 64,
    localparam int unsigned CheckWidth = cb_pkg::secded_check_width(DataWidth),
    localparam int unsigned CodeWidth  = DataWidth + CheckWidth
) (
    input  logic [DataWidth-1:0] data_i,
    output logic [CodeWidth-1:0] code_o
);

  // CHECK MATRIX
  // Data columns are the odd-weight vectors of weight three and up, lightest first.
  // This function runs only at elaboration, so it is left out of coverage.
  // verilator coverage_off
  function automatic logic [CheckWidth-1:0][DataWidth-1:0] row_masks();
    logic [CheckWidth-1:0][DataWidth-1:0] masks;
    int unsigned column;
    masks  = '0;
    column = 0;
    for (int unsigned weight = 3; weight <= CheckWidth; weight += 2) begin
      for (int unsigned value = 0; value < (2 ** CheckWidth); value++) begin
        if ($countones(value) == weight && column < DataWidth) begin
          for (int unsigned row = 0; row < CheckWidth; row++) begin
            masks[row][column] = value[row];
          end
          column++;
        end
      end
    end
    return masks;
  endfunction
  // verilator coverage_on

  localparam logic [CheckWidth-1:0][DataWidth-1:0] RowMask = row_masks();

  // ENCODE
  logic [CheckWidth-1:0] check;

  always_comb begin
    for (int unsigned row = 0; row < CheckWidth; row++) begin
      check[row] = ^(data_i & RowMask[row]);
    end
  end

  assign code_o = {check, data_i};

  // ASSERTIONS
  if (DataWidth < 2) begin : g_width_check
    $error("cb_secded_enc needs at least two data bits");
  end

endmodule
