// Unit bench of env_cordic (envelope demodulator specification, sections 7.4 and 7.5): signed
// Q15 operands (rails, zeros, random) one per cycle or with gaps, against the vectoring
// recurrence of 7.4 written here: magnitude, clamp flag, 16 cycles after the operand cycle,
// held until the next; and the error bound |m - 16 sqrt(I^2 + Q^2)| <= 3.
`timescale 1ns / 1ps
module tb_env_cordic;
  `include "env_unit.svh"
  logic dem_cor_valid;
  logic [15:0] dem_cor_i, dem_cor_q;
  logic cor_valid_q, cor_sat_q;
  logic [19:0] cor_mag_q;
  env_cordic u_dut (.*);
  typedef struct {
    int due;
    logic [19:0] mag;
    logic sat;
  } pend_t;
  pend_t pend[$];
  logic [19:0] held;
  logic held_known;
  real worst;

  function automatic longint ref_m(input logic signed [15:0] i, input logic signed [15:0] q);
    longint a, b, x, y, xn;
    a = i < 0 ? -longint'(i) : longint'(i);
    b = q < 0 ? -longint'(q) : longint'(q);
    x = a * 64;
    y = b * 64;
    for (int n = 0; n < 12; n++) begin
      if (y >= 0) begin
        xn = x + (y >>> n);
        y  = y - (x >>> n);
      end else begin
        xn = x - (y >>> n);
        y  = y + (x >>> n);
      end
      x = xn;
    end
    return (x * 5094007 + (64'sd1 <<< 24)) >>> 25;
  endfunction

  function automatic logic [15:0] pick();
    case (urand(
        6
    ))
      0: return 16'h8000;
      1: return 16'h7FFF;
      2: return 16'h0000;
      3: return 16'(urand(64)) - 16'd32;
      default: return 16'($random(seed));
    endcase
  endfunction

  initial begin
    dem_cor_valid = 0;
    held_known = 0;
    worst = 0;
    repeat (2) @(posedge clk);
    #1 rst_n = 1;
    for (int k = 0; k < 30000; k++) begin
      dem_cor_valid = (k % 1000 < 500) ? 1'b1 : urand(3) == 0;
      dem_cor_i = pick();
      dem_cor_q = pick();
      if (dem_cor_valid) begin
        pend_t e;
        longint mm;
        real r;
        mm = ref_m(dem_cor_i, dem_cor_q);
        r  = 16.0 * $sqrt($itor($signed(dem_cor_i)) ** 2 + $itor($signed(dem_cor_q)) ** 2);
        if (mm <= 524287 && ($itor(mm) - r > worst || r - $itor(mm) > worst))
          worst = ($itor(mm) > r) ? $itor(mm) - r : r - $itor(mm);
        e.due = k + 16;
        e.sat = mm > 524287;
        e.mag = e.sat ? 20'h7FFFF : 20'(mm);
        pend.push_back(e);
      end
      #1;
      if (pend.size() > 0 && pend[0].due == k) begin
        check(cor_valid_q && cor_mag_q == pend[0].mag && cor_sat_q == pend[0].sat, $sformatf(
              "magnitude %0d sat %b, model %0d %b", cor_mag_q, cor_sat_q, pend[0].mag, pend[0].sat
              ));
        held = pend[0].mag;
        held_known = 1;
        void'(pend.pop_front());
      end else begin
        check(!cor_valid_q, "cor_valid_q without an operand 16 cycles before");
        if (held_known) check(cor_mag_q == held, "cor_mag_q not held");
      end
      @(posedge clk);
      #1;
    end
    check(worst <= 3.0, $sformatf("error bound: worst %f", worst));
    $display("env_cordic: worst |m - 16 |(I, Q)|| = %f Q19 units", worst);
    finish_test("env_cordic");
  end
endmodule
