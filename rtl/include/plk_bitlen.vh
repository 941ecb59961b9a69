// Bit length function

// Bit length of a value below 2^64
function automatic [6:0] bitlen;
  input [63:0] value;
  integer i;
  begin
    bitlen = 7'd0;
    for (i = 0; i < 64; i = i + 1) begin
      if (value[i]) bitlen = i[6:0] + 7'd1;
    end
  end
endfunction
