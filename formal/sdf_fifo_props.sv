// Formal property wrapper of sdf_fifo with sdf_fifo_mem (sigma-delta front end specification,
// sections 8 and 11): up to eight samples offered at one edge, taken in channel order, the i-th
// kept while level + i < 16; level within 0..16 and moved by writes minus pops, a dropped sample
// with its channel's pulse and GAP on that channel's next sample, valid whenever a sample is
// held, valid and payload held until ready, and no sample lost, duplicated or reordered (one
// watched sample, chosen freely among those offered, must reach the head intact after exactly
// the samples written before it).
// The concurrent-SVA twin is tb/checkers/sdf_fifo_formal_sva.sv.
module sdf_fifo_props (
    input logic         clk,
    input logic         rst_n,
    input logic [  7:0] comb_valid_q,
    input logic [127:0] comb_data_q,
    input logic [  7:0] comb_sat_q,
    input logic [  7:0] comb_first_q,
    input logic         sdf_out_ready,
    input logic         watch,          // free: picks the watched sample among the writes
    input logic [  2:0] watch_ch        // and its channel
);
  `include "sdf_defs.vh"

  logic         sdf_out_valid;
  logic [ 15:0] sdf_out_data;
  logic [  2:0] sdf_out_chan;
  logic [  2:0] sdf_out_flags;
  logic [  7:0] fifo_drop_q;
  logic [  4:0] fifo_level_q;
  logic [  7:0] fifo_mem_wr_en;
  logic [ 31:0] fifo_mem_wr_addr;
  logic [175:0] fifo_mem_wr_data;
  logic [  3:0] fifo_mem_rd_addr;
  logic [ 21:0] fmem_rd_data;

  sdf_fifo u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .comb_valid_q    (comb_valid_q),
      .comb_data_q     (comb_data_q),
      .comb_sat_q      (comb_sat_q),
      .comb_first_q    (comb_first_q),
      .sdf_out_ready   (sdf_out_ready),
      .sdf_out_valid   (sdf_out_valid),
      .sdf_out_data    (sdf_out_data),
      .sdf_out_chan    (sdf_out_chan),
      .sdf_out_flags   (sdf_out_flags),
      .fifo_drop_q     (fifo_drop_q),
      .fifo_level_q    (fifo_level_q),
      .fifo_mem_wr_en  (fifo_mem_wr_en),
      .fifo_mem_wr_addr(fifo_mem_wr_addr),
      .fifo_mem_wr_data(fifo_mem_wr_data),
      .fifo_mem_rd_addr(fifo_mem_rd_addr),
      .fmem_rd_data    (fmem_rd_data)
  );

  sdf_fifo_mem u_mem (
      .clk             (clk),
      .fifo_mem_wr_en  (fifo_mem_wr_en),
      .fifo_mem_wr_addr(fifo_mem_wr_addr),
      .fifo_mem_wr_data(fifo_mem_wr_data),
      .fifo_mem_rd_addr(fifo_mem_rd_addr),
      .fmem_rd_data    (fmem_rd_data)
  );

  // ------------------------------------------------------------ reference model (section 8)
  // Samples held (written, not yet taken), per-channel pending gap, and the watched sample:
  // its word as the specification says it leaves, and the samples still ahead of it.
  localparam [4:0] DEPTH = 5'd16;

  logic [ 4:0] ref_count_q;
  logic [ 7:0] ref_gap_q;
  logic [ 7:0] kept;
  logic [23:0] rank;  // offered samples of lower channels, 3 bits per channel
  logic [ 4:0] n_kept;
  logic        pop;
  logic [21:0] head_word;
  logic [21:0] wch_offer;
  logic        wch_on_q;  // the watched sample is held
  logic        wch_used_q;  // a sample was watched since reset
  logic [21:0] wch_word_q;
  logic [ 4:0] wch_ahead_q;

  always_comb begin
    logic [3:0] count;
    count  = 4'd0;
    n_kept = 5'd0;
    for (int c = 0; c < 8; c++) begin
      rank[3*c+:3] = count[2:0];
      kept[c] = comb_valid_q[c] && ({1'b0, ref_count_q} + {2'b0, count} < 6'd16);
      if (comb_valid_q[c]) count = count + 4'd1;
      if (kept[c]) n_kept = n_kept + 5'd1;
    end
  end
  assign pop = sdf_out_valid && sdf_out_ready;
  assign wch_offer = {
    comb_first_q[watch_ch],
    ref_gap_q[watch_ch],
    comb_sat_q[watch_ch],
    watch_ch,
    comb_data_q[16*watch_ch+:16]
  };
  assign head_word = {sdf_out_flags, sdf_out_chan, sdf_out_data};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_count_q <= 5'd0;
      ref_gap_q   <= 8'd0;
      wch_on_q    <= 1'b0;
      wch_used_q  <= 1'b0;
      wch_word_q  <= 22'd0;
      wch_ahead_q <= 5'd0;
    end else begin
      ref_count_q <= ref_count_q + n_kept - {4'd0, pop};
      ref_gap_q   <= (ref_gap_q & ~comb_valid_q) | (comb_valid_q & ~kept);
      if (kept[watch_ch] && watch && !wch_used_q) begin
        wch_on_q    <= 1'b1;
        wch_used_q  <= 1'b1;
        wch_word_q  <= wch_offer;
        wch_ahead_q <= ref_count_q - {4'd0, pop} + {2'd0, rank[3*watch_ch+:3]};
      end else if (wch_on_q && pop) begin
        if (wch_ahead_q == 5'd0) begin
          wch_on_q <= 1'b0;
        end else begin
          wch_ahead_q <= wch_ahead_q - 5'd1;
        end
      end
    end
  end

  // ------------------------------------------------------------ history
  logic        past_valid;
  logic        prev_rst_n;
  logic [ 7:0] prev_drops;  // samples offered and not kept
  logic        prev_stall;  // valid and not ready
  logic [21:0] prev_head_word;

  initial past_valid = 1'b0;
  always_ff @(posedge clk) begin
    past_valid     <= 1'b1;
    prev_rst_n     <= rst_n;
    prev_drops     <= comb_valid_q & ~kept;
    prev_stall     <= sdf_out_valid && !sdf_out_ready;
    prev_head_word <= head_word;
  end

  // ------------------------------------------------------------ assumptions (inputs only)
  // Verification starts from reset; afterwards reset may come at any cycle.
  always_comb if (!past_valid) assume (!rst_n);

  // ------------------------------------------------------------ properties
  // F1 The level counts the samples written and not yet taken, never above 16: a sample
  // offered at full is not written, even when the head leaves at that edge.
  p_level :
  assert property (@(posedge clk) !rst_n || ((fifo_level_q == ref_count_q) && (ref_count_q <= DEPTH)));
  // F2 A sample is presented whenever one is held.
  p_valid :
  assert property (@(posedge clk) !rst_n || (sdf_out_valid == (ref_count_q != 5'd0)));
  // F3 A sample not kept raises the one-cycle drop pulse of its channel, and only then.
  p_drop :
  assert property (@(posedge clk)
      !(past_valid && rst_n && prev_rst_n) || (fifo_drop_q == prev_drops));
  // F4 Valid and payload hold while the sink is not ready.
  p_hold :
  assert property (@(posedge clk)
      !(past_valid && rst_n && prev_rst_n && prev_stall) ||
      (sdf_out_valid && (head_word == prev_head_word)));
  // F5 The watched sample is at the head, intact and with GAP if its channel lost one
  // before it, once every sample written before it has left: none lost, duplicated or passed.
  p_order :
  assert property (@(posedge clk)
      !(rst_n && wch_on_q && (wch_ahead_q == 5'd0)) ||
      (sdf_out_valid && (head_word == wch_word_q)));

  // ------------------------------------------------------------ lemmas (proved as well)
  // The memory holds the samples behind the head, between the read and the write pointer;
  // the pending-gap bits are the model's; the watched sample sits at its place.
  logic [ 3:0] mem_count;
  logic [ 3:0] wch_slot;
  logic [21:0] wch_mem_word;
  assign mem_count = u_dut.fifo_wr_ptr_q - u_dut.fifo_rd_ptr_q;
  assign wch_slot = u_dut.fifo_rd_ptr_q + wch_ahead_q[3:0] - 4'd1;
  assign wch_mem_word = u_mem.fmem_words_q[wch_slot*SDF_WORD_W+:SDF_WORD_W];

  l_mem_count :
  assert property (@(posedge clk)
      !rst_n || (ref_count_q == ({4'd0, sdf_out_valid} + {1'b0, mem_count})));
  l_gap :
  assert property (@(posedge clk) !rst_n || (u_dut.fifo_gap_q == ref_gap_q));
  l_watch_place :
  assert property (@(posedge clk)
      !(rst_n && wch_on_q) ||
      ((wch_ahead_q < ref_count_q) && ((wch_ahead_q == 5'd0) || (wch_mem_word == wch_word_q))));

endmodule
