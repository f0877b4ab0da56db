// Data bit j takes the j-th odd-weight column of weight 3 or more, by
// weight and then value, as the specification defines the code.
function automatic logic [CODE_W-1:0] ref_code(logic [K-1:0] data, int width);
  int checks = width <= 64 ? 8 : width <= 128 ? 9 : 10;
  int column = 0;
  logic [CODE_W-1:0] code = CODE_W'(data);
  for (int weight = 3; weight <= checks; weight += 2) begin
    for (int value = 0; value < (1 << checks); value++) begin
      if ($countones(value) == weight && column < width) begin
        if (data[column]) for (int row = 0; row < checks; row++) code[width+row] ^= value[row];
        column++;
      end
    end
  end
  return code;
endfunction
