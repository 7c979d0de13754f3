// Place of the highest one in a word, or zero for a word without one.
// The including module sets LEADING_IN_W and LEADING_PLACE_W first.
function automatic [LEADING_PLACE_W-1:0] leading_one;
  input [LEADING_IN_W-1:0] word;
  integer place;
  begin
    leading_one = {LEADING_PLACE_W{1'b0}};
    for (place = 0; place < LEADING_IN_W; place = place + 1) begin
      if (word[place]) begin
        leading_one = place[LEADING_PLACE_W-1:0];
      end
    end
  end
endfunction
