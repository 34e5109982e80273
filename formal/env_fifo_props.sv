// Formal property wrapper of env_in and env_out with their env_fifo_mem (envelope demodulator
// specification, sections 10 and 12.2): the input FIFO never drops (ready exactly when fewer
// than 8 are held, level = handshakes - pops), the output FIFO never drops silently (an output
// offered at 8 held raises its channel's pulse and GAP on its next output), and in both one
// watched word, chosen freely, reaches the head intact after exactly the words before it.
// The concurrent-SVA twins are tb/checkers/env_infifo_chk.sv and env_outfifo_chk.sv.
module env_fifo_props (
    input logic        clk,
    input logic        rst_n,
    input logic        env_in_valid,
    input logic [15:0] env_in_data,
    input logic [ 2:0] env_in_chan,
    input logic [ 2:0] env_in_flags,
    input logic        seq_pop,
    input logic        dec_valid_q,
    input logic [ 2:0] dec_chan_q,
    input logic [15:0] dec_data_q,
    input logic [ 2:0] dec_flags_q,
    input logic        env_out_ready,
    input logic        watch_in,       // free: picks the watched input sample
    input logic        watch_out       // free: picks the watched output
);
  `include "env_defs.vh"

  logic env_in_ready, in_valid_q, in_mem_wr_en;
  logic [15:0] in_data_q;
  logic [2:0] in_chan_q, in_flags_q, in_mem_wr_addr, in_mem_rd_addr;
  logic [3:0] in_level_q;
  logic [21:0] in_mem_wr_data, imem_rd_data;
  logic env_out_valid, out_mem_wr_en;
  logic [15:0] env_out_data;
  logic [2:0] env_out_chan, env_out_flags, out_mem_wr_addr, out_mem_rd_addr;
  logic [7:0] out_drop_q;
  logic [3:0] out_level_q;
  logic [21:0] out_mem_wr_data, omem_rd_data;

  env_in u_in (
      .clk           (clk),
      .rst_n         (rst_n),
      .env_in_valid  (env_in_valid),
      .env_in_data   (env_in_data),
      .env_in_chan   (env_in_chan),
      .env_in_flags  (env_in_flags),
      .env_in_ready  (env_in_ready),
      .seq_pop       (seq_pop),
      .in_valid_q    (in_valid_q),
      .in_data_q     (in_data_q),
      .in_chan_q     (in_chan_q),
      .in_flags_q    (in_flags_q),
      .in_level_q    (in_level_q),
      .in_mem_wr_en  (in_mem_wr_en),
      .in_mem_wr_addr(in_mem_wr_addr),
      .in_mem_wr_data(in_mem_wr_data),
      .in_mem_rd_addr(in_mem_rd_addr),
      .imem_rd_data  (imem_rd_data)
  );
  env_fifo_mem #(
      .DEPTH(8),
      .AW   (3),
      .WIDTH(22)
  ) u_imem (
      .clk         (clk),
      .mem_wr_en   (in_mem_wr_en),
      .mem_wr_addr (in_mem_wr_addr),
      .mem_wr_data (in_mem_wr_data),
      .mem_rd_addr (in_mem_rd_addr),
      .fmem_rd_data(imem_rd_data)
  );
  env_out u_out (
      .clk            (clk),
      .rst_n          (rst_n),
      .dec_valid_q    (dec_valid_q),
      .dec_chan_q     (dec_chan_q),
      .dec_data_q     (dec_data_q),
      .dec_flags_q    (dec_flags_q),
      .env_out_ready  (env_out_ready),
      .env_out_valid  (env_out_valid),
      .env_out_data   (env_out_data),
      .env_out_chan   (env_out_chan),
      .env_out_flags  (env_out_flags),
      .out_drop_q     (out_drop_q),
      .out_level_q    (out_level_q),
      .out_mem_wr_en  (out_mem_wr_en),
      .out_mem_wr_addr(out_mem_wr_addr),
      .out_mem_wr_data(out_mem_wr_data),
      .out_mem_rd_addr(out_mem_rd_addr),
      .omem_rd_data   (omem_rd_data)
  );
  env_fifo_mem #(
      .DEPTH(8),
      .AW   (3),
      .WIDTH(22)
  ) u_omem (
      .clk         (clk),
      .mem_wr_en   (out_mem_wr_en),
      .mem_wr_addr (out_mem_wr_addr),
      .mem_wr_data (out_mem_wr_data),
      .mem_rd_addr (out_mem_rd_addr),
      .fmem_rd_data(omem_rd_data)
  );

  // ------------------------------------------------------------ reference models (section 10)
  localparam [3:0] DEPTH = 4'd8;
  logic [3:0] ri_count_q, ro_count_q;
  logic [7:0] ro_gap_q;
  logic i_write, i_pop, o_full, o_write, o_pop;
  logic [21:0] i_word, i_head, o_word, o_head;
  logic wi_on_q, wi_used_q, wo_on_q, wo_used_q;
  logic [21:0] wi_word_q, wo_word_q;
  logic [3:0] wi_ahead_q, wo_ahead_q;

  assign i_write = env_in_valid && env_in_ready;
  assign i_pop = seq_pop && in_valid_q;
  assign i_word = {env_in_flags, env_in_chan, env_in_data};
  assign i_head = {in_flags_q, in_chan_q, in_data_q};
  assign o_full = (ro_count_q == DEPTH);
  assign o_write = dec_valid_q && !o_full;
  assign o_pop = env_out_valid && env_out_ready;
  assign o_word = {
    dec_flags_q[2], dec_flags_q[1] | ro_gap_q[dec_chan_q], dec_flags_q[0], dec_chan_q, dec_data_q
  };
  assign o_head = {env_out_flags, env_out_chan, env_out_data};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ri_count_q <= 4'd0;
      ro_count_q <= 4'd0;
      ro_gap_q   <= 8'd0;
      wi_on_q    <= 1'b0;
      wi_used_q  <= 1'b0;
      wi_word_q  <= 22'd0;
      wi_ahead_q <= 4'd0;
      wo_on_q    <= 1'b0;
      wo_used_q  <= 1'b0;
      wo_word_q  <= 22'd0;
      wo_ahead_q <= 4'd0;
    end else begin
      ri_count_q <= ri_count_q + {3'd0, i_write} - {3'd0, i_pop};
      ro_count_q <= ro_count_q + {3'd0, o_write} - {3'd0, o_pop};
      if (dec_valid_q) ro_gap_q[dec_chan_q] <= o_full;
      if (i_write && watch_in && !wi_used_q) begin
        wi_on_q    <= 1'b1;
        wi_used_q  <= 1'b1;
        wi_word_q  <= i_word;
        wi_ahead_q <= ri_count_q - {3'd0, i_pop};
      end else if (wi_on_q && i_pop) begin
        if (wi_ahead_q == 4'd0) wi_on_q <= 1'b0;
        else wi_ahead_q <= wi_ahead_q - 4'd1;
      end
      if (o_write && watch_out && !wo_used_q) begin
        wo_on_q    <= 1'b1;
        wo_used_q  <= 1'b1;
        wo_word_q  <= o_word;
        wo_ahead_q <= ro_count_q - {3'd0, o_pop};
      end else if (wo_on_q && o_pop) begin
        if (wo_ahead_q == 4'd0) wo_on_q <= 1'b0;
        else wo_ahead_q <= wo_ahead_q - 4'd1;
      end
    end
  end

  logic past_valid, prev_rst_n, prev_drop, prev_stall;
  logic [ 2:0] prev_chan;
  logic [21:0] prev_o_head;
  initial past_valid = 1'b0;
  always_ff @(posedge clk) begin
    past_valid  <= 1'b1;
    prev_rst_n  <= rst_n;
    prev_drop   <= dec_valid_q && o_full;
    prev_chan   <= dec_chan_q;
    prev_stall  <= env_out_valid && !env_out_ready;
    prev_o_head <= o_head;
  end

  // ------------------------------------------------------------ assumptions (inputs only)
  always_comb if (!past_valid) assume (!rst_n);
  // the sequencer pops only a valid head (12.2)
  always_comb assume (!seq_pop || in_valid_q);

  // ------------------------------------------------------------ properties
  // I1 level = handshakes - pops, at most 8; I2 ready exactly below 8 (one edge after reset):
  // an offered sample is never refused into a full FIFO, so none is dropped; I3 head valid.
  p_in_level :
  assert property (@(posedge clk) !rst_n || (in_level_q == ri_count_q && ri_count_q <= DEPTH));
  p_in_ready :
  assert property (@(posedge clk)
      !(rst_n && prev_rst_n && past_valid) || (env_in_ready == (ri_count_q != DEPTH)));
  p_in_valid :
  assert property (@(posedge clk) !rst_n || (in_valid_q == (ri_count_q != 4'd0)));
  // I4 the watched input sample reaches the head intact after the ones before it
  p_in_order :
  assert property (@(posedge clk)
      !(rst_n && wi_on_q && wi_ahead_q == 4'd0) || (in_valid_q && i_head == wi_word_q));
  // O1 level; O2 valid; O3 a drop only at 8 held, with its channel's pulse (never silent)
  p_out_level :
  assert property (@(posedge clk) !rst_n || (out_level_q == ro_count_q && ro_count_q <= DEPTH));
  p_out_valid :
  assert property (@(posedge clk) !rst_n || (env_out_valid == (ro_count_q != 4'd0)));
  p_out_drop :
  assert property (@(posedge clk)
      !(past_valid && rst_n && prev_rst_n) ||
      (out_drop_q == (prev_drop ? (8'd1 << prev_chan) : 8'd0)));
  // O4 valid and payload hold while not ready; O5 the watched output intact, in order, GAP
  // set when its channel lost one before it
  p_out_hold :
  assert property (@(posedge clk)
      !(past_valid && rst_n && prev_rst_n && prev_stall) ||
      (env_out_valid && o_head == prev_o_head));
  p_out_order :
  assert property (@(posedge clk)
      !(rst_n && wo_on_q && wo_ahead_q == 4'd0) || (env_out_valid && o_head == wo_word_q));

  // ------------------------------------------------------------ lemmas (proved as well)
  logic [2:0] i_mem_count, o_mem_count, wi_slot, wo_slot;
  assign i_mem_count = u_in.in_wr_ptr_q - u_in.in_rd_ptr_q;
  assign o_mem_count = u_out.out_wr_ptr_q - u_out.out_rd_ptr_q;
  assign wi_slot = u_in.in_rd_ptr_q + wi_ahead_q[2:0] - 3'd1;
  assign wo_slot = u_out.out_rd_ptr_q + wo_ahead_q[2:0] - 3'd1;
  l_in_mem :
  assert property (@(posedge clk)
      !rst_n || (ri_count_q == {3'd0, in_valid_q} + {1'b0, i_mem_count}));
  l_out_mem :
  assert property (@(posedge clk)
      !rst_n || (ro_count_q == {3'd0, env_out_valid} + {1'b0, o_mem_count}));
  l_gap :
  assert property (@(posedge clk) !rst_n || (u_out.out_gap_q == ro_gap_q));
  l_in_place :
  assert property (@(posedge clk)
      !(rst_n && wi_on_q) || (wi_ahead_q < ri_count_q &&
      (wi_ahead_q == 4'd0 || u_imem.fmem_words_q[wi_slot*22+:22] == wi_word_q)));
  l_out_place :
  assert property (@(posedge clk)
      !(rst_n && wo_on_q) || (wo_ahead_q < ro_count_q &&
      (wo_ahead_q == 4'd0 || u_omem.fmem_words_q[wo_slot*22+:22] == wo_word_q)));
endmodule
