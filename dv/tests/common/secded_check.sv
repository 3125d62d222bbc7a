// Exhaustive single and double errors on random words for one SECDED width.
module secded_check #(
    parameter int unsigned DataWidth = 64,
    parameter int unsigned Words = 12,
    localparam int unsigned CheckWidth = cb_pkg::secded_check_width(DataWidth),
    localparam int unsigned CodeWidth = DataWidth + CheckWidth
) (
    input  logic        start_i,
    output logic        done_o,
    output int unsigned errors_o
);

  // Poison flips the check bits of the package mask in a freshly encoded word.
  localparam logic [CodeWidth-1:0] PoisonMask = CodeWidth'(cb_pkg::SecdedPoisonMask) << DataWidth;

  logic [DataWidth-1:0] data;
  logic [CodeWidth-1:0] code;
  logic [CodeWidth-1:0] received;
  logic [DataWidth-1:0] decoded;
  logic                 corrected;
  logic                 uncorrectable;

  cb_secded_enc #(
      .DataWidth(DataWidth)
  ) u_enc (
      .data_i(data),
      .code_o(code)
  );

  cb_secded_dec #(
      .DataWidth(DataWidth)
  ) u_dec (
      .code_i         (received),
      .data_o         (decoded),
      .corrected_o    (corrected),
      .uncorrectable_o(uncorrectable)
  );

  task automatic expect_outcome(input string what, input logic want_corrected,
                                input logic want_uncorrectable, input logic check_data);
    #1;
    if (corrected !== want_corrected || uncorrectable !== want_uncorrectable ||
        (check_data && decoded !== data)) begin
      errors_o++;
      if (errors_o < 10) begin
        $display("secded_check %0d: %s on %h gave data %h corrected %b uncorrectable %b",
                 DataWidth, what, data, decoded, corrected, uncorrectable);
      end
    end
  endtask

  function automatic logic [DataWidth-1:0] word_for(int unsigned index);
    logic [DataWidth-1:0] word;
    case (index)
      0: word = '0;
      1: word = '1;
      default: begin
        for (int unsigned chunk = 0; chunk < DataWidth; chunk += 32) begin
          word = (word << 32) | DataWidth'($urandom());
        end
      end
    endcase
    return word;
  endfunction

  initial begin
    done_o   = 1'b0;
    errors_o = 0;
    data     = '0;
    received = '0;
    wait (start_i);

    for (int unsigned index = 0; index < Words; index++) begin
      data = word_for(index);
      #1;
      if (code[DataWidth-1:0] !== data) begin
        errors_o++;
        $display("secded_check %0d: code does not carry the data bits", DataWidth);
      end

      // CLEAN WORD
      received = code;
      expect_outcome("clean word", 1'b0, 1'b0, 1'b1);

      // EVERY SINGLE-BIT ERROR
      for (int unsigned first = 0; first < CodeWidth; first++) begin
        received = code ^ (CodeWidth'(1) << first);
        expect_outcome($sformatf("flip of bit %0d", first), 1'b1, 1'b0, 1'b1);
      end

      // EVERY DOUBLE-BIT ERROR
      for (int unsigned first = 0; first < CodeWidth; first++) begin
        for (int unsigned second = first + 1; second < CodeWidth; second++) begin
          received = code ^ (CodeWidth'(1) << first) ^ (CodeWidth'(1) << second);
          expect_outcome($sformatf("flip of bits %0d and %0d", first, second), 1'b0, 1'b1, 1'b0);
        end
      end

      // POISON
      received = code ^ PoisonMask;
      expect_outcome("poison", 1'b0, 1'b1, 1'b0);
    end

    done_o = 1'b1;
  end

endmodule
