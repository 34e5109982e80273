// Stream sink monitor of the sdf_top bench: records every sample when first presented ("P edge
// channel data flags", edge after which it shows) and every handshake ("T edge"), and checks that
// valid and the payload hold until ready. The bench drives sdf_out_ready.
`timescale 1ns / 1ps
module sdf_tb_sink (
    input  logic          clk,
    input  logic          rst_n,
    input  logic          armed,       // after the power-on reset
    input  logic   [31:0] tb_edge,
    input  logic   [31:0] rec_fd,
    input  logic          valid,
    input  logic          ready,
    input  logic   [15:0] data,
    input  logic   [ 2:0] chan,
    input  logic   [ 2:0] flags,
    output integer        pops,
    output integer        presents,
    output integer        idle_cycles  // cycles since valid was last seen high
);
  logic          valid_q;
  logic   [21:0] payload_q;
  integer        pop_edge_q;
  integer        checks;

  initial begin
    pops = 0;
    presents = 0;
    idle_cycles = 0;
    valid_q = 1'b0;
    payload_q = 22'd0;
    pop_edge_q = -1;
    checks = 0;
  end

  // handshake: valid and ready as held before this edge
  always @(posedge clk) begin
    if (armed && rst_n && valid === 1'b1 && ready === 1'b1) begin
      pop_edge_q = tb_edge + 1;
      pops = pops + 1;
      $fdisplay(rec_fd, "T %0d", tb_edge + 1);
    end
  end

  // a reset shorter than a clock cycle ends the held sample too
  always @(negedge rst_n) valid_q = 1'b0;

  always @(negedge clk) begin
    if (!rst_n || !armed) begin
      valid_q = 1'b0;
    end else begin
      if (valid !== 1'b0 && valid !== 1'b1) $fatal(1, "sdf_tb_sink: sdf_out_valid unknown");
      if (valid_q && pop_edge_q != tb_edge) begin
        if (!valid) $fatal(1, "sdf_tb_sink: valid fell without ready at edge %0d", tb_edge);
        if ({flags, chan, data} !== payload_q)
          $fatal(1, "sdf_tb_sink: payload changed without ready at edge %0d", tb_edge);
        checks = checks + 1;
      end
      if (valid && (!valid_q || pop_edge_q == tb_edge)) begin
        if ((^{flags, chan, data}) === 1'bx) $fatal(1, "sdf_tb_sink: payload unknown");
        $fdisplay(rec_fd, "P %0d %0d %04h %0d", tb_edge, chan, data, flags);
        presents = presents + 1;
      end
      valid_q = valid;
      payload_q = {flags, chan, data};
      idle_cycles = valid ? 0 : idle_cycles + 1;
    end
  end
endmodule
