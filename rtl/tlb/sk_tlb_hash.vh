// set index hash: the low domain bits enter in reverse order, so that
// consecutive domain numbers spread over the high set bits and do not
// collide with neighbouring pages of one guest
function [SET_W-1:0] domain_spread;
  input [`SK_DOM_W-1:0] domain;
  integer bit_index;
  begin
    for (bit_index = 0; bit_index < SET_W; bit_index = bit_index + 1) begin
      domain_spread[bit_index] = domain[SET_W-1-bit_index];
    end
  end
endfunction
