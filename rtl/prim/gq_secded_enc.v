// Hsiao SECDED encoder.
module gq_secded_enc #(
    parameter K = 256
) (
    input  wire [               K-1:0] data,
    output wire [K+gq_secded_r(K)-1:0] code
);

  `include "gq_secded.vh"

  localparam R = gq_secded_r(K);

  // ROW MASKS OF THE CHECK MATRIX
  function [R*K-1:0] row_masks(input integer rows);
    integer row;
    integer data_bit;
    integer column;
    begin
      row_masks = {R * K{1'b0}};
      for (data_bit = 0; data_bit < K; data_bit = data_bit + 1) begin
        column = gq_secded_column(rows, data_bit);
        for (row = 0; row < rows; row = row + 1) row_masks[row*K+data_bit] = column[row];
      end
    end
  endfunction

  localparam [R*K-1:0] ROW_MASK = row_masks(R);

  // CHECK BITS
  reg     [R-1:0] check;
  integer         check_bit;

  always @* begin
    for (check_bit = 0; check_bit < R; check_bit = check_bit + 1) begin
      check[check_bit] = ^(data & ROW_MASK[check_bit*K+:K]);
    end
  end

  assign code = {check, data};

endmodule
