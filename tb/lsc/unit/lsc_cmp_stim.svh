// Operand stimulus of the tree and compare unit benches (included inside the bench module):
// random main vectors, the shadow equal to it but for sparse differences, sparse flips, for
// the pair's configuration (W1, G1) and a 32-group one (W2, G2).
localparam integer W1 = 181;
localparam integer G1 = 7;
localparam logic [G1*16-1:0] GEND1 = {16'd180, 16'd161, 16'd155, 16'd154, 16'd96, 16'd95, 16'd57};
localparam integer W2 = 302;
localparam integer G2 = 32;
function automatic logic [G2*16-1:0] make_end2();
  integer g;
  integer last;
  last = 255;
  make_end2[15:0] = 16'(last);
  for (g = 1; g < G2; g = g + 1) begin
    last = last + ((g % 2 == 1) ? 1 : 2);
    make_end2[16*g+:16] = 16'(last);
  end
endfunction
localparam logic [G2*16-1:0] GEND2 = make_end2();

logic [W2-1:0] op_main;
logic [W2-1:0] op_shadow;
logic [W2-1:0] op_flip_a;
logic [W2-1:0] op_flip_b;
integer diff_pct;  // per-sample probability of a difference and of each flip

function automatic logic [W2-1:0] rand_w2();
  integer k;
  for (k = 0; k < W2; k = k + 32) rand_w2[k+:32] = $urandom;
endfunction

// a few random bits set, or none
function automatic logic [W2-1:0] sparse(input integer pct);
  integer n;
  sparse = '0;
  if (int'($urandom % 100) < pct) begin
    n = rand_range(1, 3);
    repeat (n) sparse[rand_range(0, W2-1)] = 1'b1;
    if (($urandom % 8) == 0) sparse = rand_w2();
  end
endfunction

always @(negedge clk) begin
  logic [W2-1:0] m;
  m = rand_w2();
  op_main   <= m;
  op_shadow <= m ^ sparse(diff_pct);
  op_flip_a <= sparse(diff_pct / 2);
  op_flip_b <= sparse(diff_pct / 2);
end
