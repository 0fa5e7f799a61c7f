// Gray code conversion of interpolator codes, included after pmr_defs.vh

function [CODE_W-1:0] gray_to_binary;
  input [CODE_W-1:0] gray;
  integer bit_index;
  begin
    gray_to_binary[CODE_W-1] = gray[CODE_W-1];
    for (bit_index = CODE_W - 2; bit_index >= 0; bit_index = bit_index - 1) begin
      gray_to_binary[bit_index] = gray_to_binary[bit_index+1] ^ gray[bit_index];
    end
  end
endfunction
