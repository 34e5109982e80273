// Simulation model of an IHP SG13G2 single-port SRAM macro for the gate-level benches: one
// clocked port with memory, write and read enables and a bit mask; read data hold when not
// read. An unknown enable or address at a clock edge makes the read data (and a possible
// write) unknown, so an X reaching a macro input shows up instead of being hidden.
module usp_gl_sram_core #(
    parameter integer WORDS = 1024,
    parameter integer BITS  = 16,
    parameter integer AW    = 10
) (
    input  wire            clk,
    input  wire            men,
    input  wire            wen,
    input  wire            ren,
    input  wire [  AW-1:0] addr,
    input  wire [BITS-1:0] din,
    input  wire [BITS-1:0] bm,
    input  wire            bist_en,
    output wire [BITS-1:0] dout
);
  reg     [BITS-1:0] mem_q  [0:WORDS-1];
  reg     [BITS-1:0] dout_q;
  integer            word_i;

  always @(posedge clk) begin
    if (bist_en !== 1'b0 || men === 1'bx || men === 1'bz) begin
      // the BIST port is tied off in this design; anything else is not modelled
      dout_q <= {BITS{1'bx}};
    end else if (men === 1'b1) begin
      if ((wen !== 1'b0 && wen !== 1'b1) || (ren !== 1'b0 && ren !== 1'b1)) begin
        dout_q <= {BITS{1'bx}};
        if (wen !== 1'b0) begin
          for (word_i = 0; word_i < WORDS; word_i = word_i + 1) mem_q[word_i] <= {BITS{1'bx}};
        end
      end else if (^addr === 1'bx) begin
        if (ren) dout_q <= {BITS{1'bx}};
        if (wen) begin
          for (word_i = 0; word_i < WORDS; word_i = word_i + 1) mem_q[word_i] <= {BITS{1'bx}};
        end
      end else begin
        if (wen) mem_q[addr] <= (mem_q[addr] & ~bm) | (din & bm);
        if (ren) dout_q <= mem_q[addr];
      end
    end
  end

  assign dout = dout_q;
endmodule
