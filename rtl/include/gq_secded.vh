// Hsiao SECDED code parameters and parity-check matrix columns.

// There is no include guard, because every module that uses the functions
// includes a copy in its body. Local names carry a secded_ prefix to avoid
// shadowing.

// CHECK BITS FOR K DATA BITS
// Smallest r with at least k odd-weight columns of weight 3 or more.
function integer gq_secded_r(input integer secded_k);
  integer secded_r;
  begin
    secded_r = 2;
    while ((1 << (secded_r - 1)) - secded_r < secded_k) secded_r = secded_r + 1;
    gq_secded_r = secded_r;
  end
endfunction

// BINOMIAL COEFFICIENT
function integer gq_secded_binom(input integer secded_n, input integer secded_k);
  integer secded_step;
  integer secded_value;
  begin
    secded_value = 1;
    for (secded_step = 0; secded_step < secded_k; secded_step = secded_step + 1) begin
      secded_value = secded_value * (secded_n - secded_step) / (secded_step + 1);
    end
    gq_secded_binom = (secded_k < 0 || secded_k > secded_n) ? 0 : secded_value;
  end
endfunction

// COLUMN OF ONE DATA BIT
// Columns run through the r-bit vectors of odd weight 3, 5, 7 and so on, each
// weight in numeric order. The rank is unranked directly to keep elaboration
// fast for wide words.
function integer gq_secded_column(input integer secded_r, input integer secded_bit);
  integer secded_weight;
  integer secded_rank;
  integer secded_count;
  integer secded_ones;
  integer secded_row;
  integer secded_column;
  begin
    secded_weight = 3;
    secded_rank   = secded_bit;
    secded_count  = gq_secded_binom(secded_r, secded_weight);
    while (secded_rank >= secded_count && secded_weight <= secded_r) begin
      secded_rank   = secded_rank - secded_count;
      secded_weight = secded_weight + 2;
      secded_count  = gq_secded_binom(secded_r, secded_weight);
    end

    secded_column = 0;
    secded_ones   = secded_weight;
    for (secded_row = secded_r - 1; secded_row >= 0; secded_row = secded_row - 1) begin
      if (secded_ones > 0 && secded_rank >= gq_secded_binom(secded_row, secded_ones)) begin
        secded_column = secded_column | (1 << secded_row);
        secded_rank   = secded_rank - gq_secded_binom(secded_row, secded_ones);
        secded_ones   = secded_ones - 1;
      end
    end
    gq_secded_column = secded_column;
  end
endfunction
