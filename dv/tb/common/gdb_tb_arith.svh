// -----------------------------------------------------------------------------
// gdb_tb_arith.svh : reference rounding and saturation for testbenches
// -----------------------------------------------------------------------------
//
// Include inside a testbench module. Both functions follow the fixed-point
// specification, independently of the RTL.

// a / 2^s to the nearest integer, ties to even
function automatic longint rnd(longint a, int s);
  longint q, r, half;
  if (s == 0) return a;
  q = a >>> s;
  r = a - (q <<< s);
  half = 64'sd1 <<< (s - 1);
  if (r > half) return q + 1;
  if (r < half) return q;
  return q + (q & 1);
endfunction

// Symmetric saturation to w bits, counting every clipped value
function automatic int sat(longint a, int w, ref int count);
  longint m = (64'sd1 <<< (w - 1)) - 1;
  if (a > m) begin
    count++;
    return int'(m);
  end
  if (a < -m) begin
    count++;
    return int'(-m);
  end
  return int'(a);
endfunction
