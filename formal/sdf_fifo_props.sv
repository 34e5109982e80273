// Formal property wrapper of sdf_fifo with sdf_fifo_mem (sigma-delta front end specification,
// sections 8 and 11): level within 0..16 and moved by writes minus pops, a sample offered at
// full dropped with its channel's pulse and GAP on that channel's next sample, valid and payload
// held until ready, and no sample lost, duplicated or reordered (one watched sample, chosen
// freely, must reach the head intact after exactly the samples written before it).
// The concurrent-SVA twin is tb/checkers/sdf_fifo_formal_sva.sv.
module sdf_fifo_props (
    input logic        clk,
    input logic        rst_n,
    input logic        comb_valid_q,
    input logic [ 2:0] comb_chan_q,
    input logic [15:0] comb_data_q,
    input logic        comb_sat_q,
    input logic        comb_first_q,
    input logic        sdf_out_ready,
    input logic        watch           // free: picks the watched sample among the writes
);
  `include "sdf_defs.vh"

  logic        sdf_out_valid;
  logic [15:0] sdf_out_data;
  logic [ 2:0] sdf_out_chan;
  logic [ 2:0] sdf_out_flags;
  logic [ 7:0] fifo_drop_q;
  logic [ 4:0] fifo_level_q;
  logic        fifo_mem_wr_en;
  logic [ 3:0] fifo_mem_wr_addr;
  logic [21:0] fifo_mem_wr_data;
  logic [ 3:0] fifo_mem_rd_addr;
  logic [21:0] fmem_rd_data;

  sdf_fifo u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .comb_valid_q    (comb_valid_q),
      .comb_chan_q     (comb_chan_q),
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
  logic        ref_full;
  logic        offer;
  logic        accept;
  logic        pop;
  logic [21:0] offer_word;
  logic [21:0] head_word;
  logic        wch_on_q;  // the watched sample is held
  logic        wch_used_q;  // a sample was watched since reset
  logic [21:0] wch_word_q;
  logic [ 4:0] wch_ahead_q;

  assign ref_full = (ref_count_q == DEPTH);
  assign offer = comb_valid_q;
  assign accept = offer && !ref_full;
  assign pop = sdf_out_valid && sdf_out_ready;
  assign offer_word = {comb_first_q, ref_gap_q[comb_chan_q], comb_sat_q, comb_chan_q, comb_data_q};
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
      ref_count_q <= ref_count_q + {4'd0, accept} - {4'd0, pop};
      if (offer) begin
        ref_gap_q[comb_chan_q] <= ref_full;
      end
      if (accept && watch && !wch_used_q) begin
        wch_on_q    <= 1'b1;
        wch_used_q  <= 1'b1;
        wch_word_q  <= offer_word;
        wch_ahead_q <= ref_count_q - {4'd0, pop};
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
  logic        prev_drop_case;  // a sample offered while 16 were held
  logic [ 2:0] prev_chan;
  logic        prev_stall;  // valid and not ready
  logic [21:0] prev_head_word;

  initial past_valid = 1'b0;
  always_ff @(posedge clk) begin
    past_valid     <= 1'b1;
    prev_rst_n     <= rst_n;
    prev_drop_case <= offer && ref_full;
    prev_chan      <= comb_chan_q;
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
  // F3 A sample offered at full raises the one-cycle drop pulse of its channel, and only then.
  p_drop :
  assert property (@(posedge clk)
      !(past_valid && rst_n && prev_rst_n) ||
      (fifo_drop_q == (prev_drop_case ? (8'd1 << prev_chan) : 8'd0)));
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
