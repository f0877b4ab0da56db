// Reflected CRC-32 update over W data bits, byte 0 first.
module gq_crc32 #(
    parameter W = 32
) (
    input  wire [ 31:0] crc_in,
    input  wire [W-1:0] data,
    output wire [ 31:0] crc_out
);

  localparam [31:0] POLY_REFLECTED = 32'hEDB8_8320;
  localparam IN_W = 32 + W;

  // UPDATE MATRIX
  // Run the serial update at elaboration on input masks, so each output bit is
  // one balanced XOR tree. Unrolling the serial form in logic left about 30 XOR
  // levels at W = 256.
  function [32*IN_W-1:0] update_masks;
    input integer width;
    reg     [32*IN_W-1:0] state;
    reg     [   IN_W-1:0] feedback;
    integer               step;
    integer               bit_index;
    begin
      for (bit_index = 0; bit_index < 32; bit_index = bit_index + 1) begin
        state[bit_index*IN_W+:IN_W] = {IN_W{1'b0}};
        state[bit_index*IN_W+bit_index] = 1'b1;
      end

      for (step = 0; step < width; step = step + 1) begin
        feedback = state[0+:IN_W];
        feedback[32+step] = ~feedback[32+step];
        for (bit_index = 0; bit_index < 32; bit_index = bit_index + 1) begin
          if (bit_index < 31) state[bit_index*IN_W+:IN_W] = state[(bit_index+1)*IN_W+:IN_W];
          else state[bit_index*IN_W+:IN_W] = {IN_W{1'b0}};
          if (POLY_REFLECTED[bit_index])
            state[bit_index*IN_W+:IN_W] = state[bit_index*IN_W+:IN_W] ^ feedback;
        end
      end
      update_masks = state;
    end
  endfunction

  localparam [32*IN_W-1:0] MASKS = update_masks(W);

  // PARALLEL UPDATE
  wire [IN_W-1:0] crc_inputs;

  assign crc_inputs = {data, crc_in};

  genvar out_bit;
  generate
    for (out_bit = 0; out_bit < 32; out_bit = out_bit + 1) begin : g_bit
      assign crc_out[out_bit] = ^(crc_inputs & MASKS[out_bit*IN_W+:IN_W]);
    end
  endgenerate

endmodule
