// Fault-tolerant AXI4 memory slave of the lockstep fault campaign: a word array that answers any
// burst the main engine sends, including the broken ones a flipped bit makes (odd lengths, any
// address, missing WLAST), with first-beat latency, per-beat waits and ready drawn from its own
// generator, so that a run without a flip repeats itself cycle for cycle. It never stops the
// simulation: the engine's bus rules are checked by the engine's own benches, not here.
module lsc_tb_mem #(
    parameter integer WORDS_LOG2 = 16
) (
    input  logic        clk,
    input  logic        rst_n,
    // AR
    input  logic [31:0] m_axi_araddr,
    input  logic [ 7:0] m_axi_arlen,
    input  logic        m_axi_arvalid,
    output logic        m_axi_arready,
    // R
    output logic [31:0] m_axi_rdata,
    output logic [ 1:0] m_axi_rresp,
    output logic [ 3:0] m_axi_rid,
    output logic        m_axi_rlast,
    output logic        m_axi_rvalid,
    input  logic        m_axi_rready,
    // AW
    input  logic [31:0] m_axi_awaddr,
    input  logic [ 7:0] m_axi_awlen,
    input  logic        m_axi_awvalid,
    output logic        m_axi_awready,
    // W
    input  logic [31:0] m_axi_wdata,
    input  logic        m_axi_wlast,
    input  logic        m_axi_wvalid,
    output logic        m_axi_wready,
    // B
    output logic [ 1:0] m_axi_bresp,
    output logic [ 3:0] m_axi_bid,
    output logic        m_axi_bvalid,
    input  logic        m_axi_bready
);
  localparam integer WORDS = 1 << WORDS_LOG2;

  logic [31:0] mem[0:WORDS-1];
  // timing settings, set by the bench
  integer first_lat_max;
  integer beat_wait_max;
  integer ready_pct;
  // generator state: reseeded by restart() so that a run repeats
  logic [31:0] rng_q;
  // read side
  logic rd_active;
  logic [WORDS_LOG2-1:0] rd_word;
  integer rd_left;
  integer rd_wait;
  // write side
  logic aw_got;
  logic [WORDS_LOG2-1:0] wr_word;
  logic w_done;
  integer b_wait;
  integer bursts_rd;
  integer bursts_wr;

  function automatic integer draw(input integer span);
    rng_q = rng_q ^ (rng_q << 13);
    rng_q = rng_q ^ (rng_q >> 17);
    rng_q = rng_q ^ (rng_q << 5);
    draw  = (span <= 0) ? 0 : int'(rng_q % span);
  endfunction

  task automatic restart(input logic [31:0] salt);
    rng_q = 32'h9E37_79B9 ^ salt;
    if (rng_q == 32'd0) rng_q = 32'd1;
    bursts_rd = 0;
    bursts_wr = 0;
  endtask

  initial begin
    first_lat_max = 4;
    beat_wait_max = 1;
    ready_pct = 80;
    restart(32'd1);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axi_arready <= 1'b0;
      m_axi_rvalid <= 1'b0;
      m_axi_rdata <= 32'd0;
      m_axi_rresp <= 2'd0;
      m_axi_rid <= 4'd0;
      m_axi_rlast <= 1'b0;
      m_axi_awready <= 1'b0;
      m_axi_wready <= 1'b0;
      m_axi_bvalid <= 1'b0;
      m_axi_bresp <= 2'd0;
      m_axi_bid <= 4'd0;
      rd_active <= 1'b0;
      rd_left <= 0;
      rd_wait <= 0;
      rd_word <= '0;
      aw_got <= 1'b0;
      w_done <= 1'b0;
      wr_word <= '0;
      b_wait <= 0;
    end else begin
      // ---------------------------------------------------------------- read
      m_axi_arready <= !rd_active && (draw(100) < ready_pct);
      if (m_axi_arvalid && m_axi_arready && !rd_active) begin
        rd_active <= 1'b1;
        rd_word <= m_axi_araddr[WORDS_LOG2+1:2];
        rd_left <= int'(m_axi_arlen) + 1;
        rd_wait <= draw(first_lat_max + 1);
        m_axi_arready <= 1'b0;
        bursts_rd <= bursts_rd + 1;
      end
      if (m_axi_rvalid && m_axi_rready) begin
        m_axi_rvalid <= 1'b0;
        m_axi_rlast <= 1'b0;
        rd_wait <= draw(beat_wait_max + 1);
        if (rd_left == 0) rd_active <= 1'b0;
      end else if (rd_active && !m_axi_rvalid && rd_left > 0) begin
        if (rd_wait > 0) rd_wait <= rd_wait - 1;
        else begin
          m_axi_rvalid <= 1'b1;
          m_axi_rdata <= mem[rd_word];
          m_axi_rlast <= (rd_left == 1);
          rd_word <= rd_word + 1'b1;
          rd_left <= rd_left - 1;
        end
      end
      // ---------------------------------------------------------------- write
      m_axi_awready <= !aw_got && (draw(100) < ready_pct);
      if (m_axi_awvalid && m_axi_awready && !aw_got) begin
        aw_got <= 1'b1;
        wr_word <= m_axi_awaddr[WORDS_LOG2+1:2];
        m_axi_awready <= 1'b0;
        bursts_wr <= bursts_wr + 1;
      end
      m_axi_wready <= aw_got && !w_done && (draw(100) < ready_pct);
      if (m_axi_wvalid && m_axi_wready) begin
        mem[wr_word] <= m_axi_wdata;
        wr_word <= wr_word + 1'b1;
        if (m_axi_wlast) begin
          w_done <= 1'b1;
          m_axi_wready <= 1'b0;
          b_wait <= draw(4);
        end
      end
      if (aw_got && w_done && !m_axi_bvalid) begin
        if (b_wait > 0) b_wait <= b_wait - 1;
        else m_axi_bvalid <= 1'b1;
      end
      if (m_axi_bvalid && m_axi_bready) begin
        m_axi_bvalid <= 1'b0;
        aw_got <= 1'b0;
        w_done <= 1'b0;
      end
    end
  end

endmodule
