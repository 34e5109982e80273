// ubiety-spectra program loader (specification sections 6.10, 7 and 8): reads the image in
// INCR bursts of up to 16 beats inside 4 KB pages, checks the header, validates and writes
// each instruction to IMEM, writes the coefficients one per cycle, reports the first failure.
module usp_loader #(
    parameter [32:0] LINK_MASK = {33{1'b1}}
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         ctrl_load_start,
    input  wire         ctrl_load_abort,
    // verilator lint_off UNUSEDSIGNAL
    // bits 1:0 are the byte offset; the controller rejects a base that is not word aligned
    input  wire [ 31:0] ctrl_prog_base,
    // verilator lint_on UNUSEDSIGNAL
    output reg          ldr_ar_req,
    output reg  [ 31:0] ldr_ar_addr,
    output reg  [  3:0] ldr_ar_len,
    output reg          ldr_r_ready,
    input  wire         axrd_ldr_ack,
    input  wire         axrd_ldr_valid,
    input  wire [ 31:0] axrd_ldr_data,
    input  wire         axrd_ldr_err,
    input  wire         axrd_ldr_last,
    output reg          ldr_imem_wr_en,
    output reg  [  8:0] ldr_imem_wr_addr,
    output reg  [159:0] ldr_imem_wr_data,
    output reg          ldr_coef0_wr_en,
    output reg          ldr_coef1_wr_en,
    output reg  [  9:0] ldr_coef_wr_addr,
    output reg  [ 15:0] ldr_coef_wr_data,
    output reg          ldr_done,
    output reg          ldr_fail,
    output reg  [  3:0] ldr_err_code,
    output reg  [  8:0] ldr_err_index,
    output reg          ldr_busy,
    output reg  [  5:0] ldr_rsz
);
  // verilator lint_off UNUSEDPARAM
  // shared definitions: each unit uses only a subset of them
  `include "usp_defs.vh"
  // verilator lint_on UNUSEDPARAM
  `include "usp_loader_states.vh"

  localparam [11:0] LDR_HDR_WORDS = USP_HEADER_WORDS[11:0];
  localparam integer LDR_PAGE_WORDS_I = USP_AXI_PAGE_BYTES / 4;  // 32-bit words in a page
  localparam [10:0] LDR_PAGE_WORDS = LDR_PAGE_WORDS_I[10:0];
  localparam [4:0] LDR_BURST_MAX = USP_BURST_MAX[4:0];
  localparam [31:0] LDR_N_MAX = USP_IMEM_DEPTH;
  localparam [15:0] LDR_C_MAX = USP_COEF_DEPTH[15:0];
  localparam [2:0] LDR_LAST_WORD = USP_INSTR_WORDS[2:0] - 3'd1;
  localparam [USP_HDR_VER_W-1:0] LDR_VERSION = USP_IMAGE_VERSION[USP_HDR_VER_W-1:0];
  localparam [USP_HDR_RSZ_W-1:0] LDR_RSZ_MAX = USP_RSZ_MAX[USP_HDR_RSZ_W-1:0];
  // header word 1 is zero above RSZ
  localparam integer LDR_HDR_ZERO_LSB = USP_HDR_RSZ_LSB + USP_HDR_RSZ_W;
  localparam integer LDR_HDR_ZERO_W = USP_AXI_DATA_W - LDR_HDR_ZERO_LSB;

  // ------------------------------------------------------------ state
  reg  [  2:0] ldr_st_q;
  reg          ldr_abort_q;  // abort seen: finish without done or fail
  reg          ldr_fail_pend_q;  // first failure recorded, waiting for the burst to drain
  reg  [  3:0] ldr_fail_code_q;
  reg  [  8:0] ldr_fail_index_q;

  // burst engine
  reg  [ 29:0] ldr_addr_q;  // word address of the next burst
  reg  [ 11:0] ldr_rem_q;  // words of the current segment not yet requested
  reg          ldr_out_q;  // burst acknowledged, its last beat not yet seen

  // image contents
  reg  [  1:0] ldr_hdr_cnt_q;  // header word expected next
  reg  [  9:0] ldr_n_q;  // instruction count N
  reg  [ 10:0] ldr_c0_q;  // MAC0 coefficient count
  reg  [ 10:0] ldr_c1_q;  // MAC1 coefficient count
  reg  [  2:0] ldr_wcnt_q;  // word of the instruction expected next
  reg  [  8:0] ldr_index_q;  // instruction index j
  reg  [127:0] ldr_asm_q;  // first four words of the instruction
  reg  [  1:0] ldr_depth_q;  // active loops
  reg  [  8:0] ldr_end0_q;  // outer loop end
  reg  [  8:0] ldr_end1_q;  // inner loop end

  // coefficient word buffer, two entries
  reg  [ 31:0] ldr_buf0_q;
  reg  [ 31:0] ldr_buf1_q;
  reg          ldr_buf_wr_sel_q;
  reg          ldr_buf_rd_sel_q;
  reg  [  1:0] ldr_buf_occ_q;

  // coefficient writer
  reg          ldr_wr_mac_q;  // MAC of the next coefficient
  reg  [ 10:0] ldr_wr_k_q;  // index of the next coefficient
  reg          ldr_wr_half_q;  // upper half of the head word is next

  // ------------------------------------------------------------ combinational
  wire         ldr_running;
  wire [ 10:0] ldr_page_room;
  wire [ 11:0] ldr_len_cap;
  wire [  4:0] ldr_len;
  wire         ldr_issue;
  wire         ldr_beat;
  wire         ldr_stop_now;
  wire [  8:0] ldr_top_end;
  wire [159:0] ldr_word;
  wire [  3:0] val_err_code;
  wire         ldr_hdr_ok;
  wire [  5:0] ldr_hdr_rsz;
  wire         ldr_hdr_ver_ok;
  wire [ 15:0] ldr_hdr_c0;
  wire [ 15:0] ldr_hdr_c1;
  wire [ 11:0] ldr_body_words;
  wire [ 31:0] ldr_buf_head;
  wire [ 10:0] ldr_wr_count;
  wire         ldr_wr_go;
  wire         ldr_wr_last;
  wire         ldr_push;
  wire         ldr_pop;
  wire [  1:0] ldr_buf_occ_next;

  assign ldr_running = (ldr_st_q == LDR_ST_HDR) || (ldr_st_q == LDR_ST_INSTR) ||
      (ldr_st_q == LDR_ST_COEF);
  assign ldr_stop_now = ctrl_load_abort && (ldr_st_q != LDR_ST_IDLE);

  // Burst length: the segment's rest, at most 16 beats, never past the 4 KB page end.
  assign ldr_page_room = LDR_PAGE_WORDS - {1'b0, ldr_addr_q[9:0]};
  assign ldr_len_cap = (ldr_rem_q < {1'b0, ldr_page_room}) ? ldr_rem_q : {1'b0, ldr_page_room};
  assign ldr_len = (ldr_len_cap < {7'd0, LDR_BURST_MAX}) ? ldr_len_cap[4:0] : LDR_BURST_MAX;
  assign ldr_issue = ldr_running && !ldr_stop_now && !ldr_ar_req && !ldr_out_q &&
      (ldr_rem_q != 12'd0);

  assign ldr_beat = axrd_ldr_valid && ldr_running && !ldr_stop_now;

  // Header rules (section 8, HEADER), one word per beat.
  assign ldr_hdr_c0 = axrd_ldr_data[15:0];
  assign ldr_hdr_c1 = axrd_ldr_data[31:16];
  // Word 1: version, region size RSZ (0..32), upper bits zero.
  assign ldr_hdr_rsz = axrd_ldr_data[USP_HDR_RSZ_LSB+:USP_HDR_RSZ_W];
  assign ldr_hdr_ver_ok = (axrd_ldr_data[USP_HDR_VER_W-1:0] == LDR_VERSION) &&
      (ldr_hdr_rsz <= LDR_RSZ_MAX) &&
      (axrd_ldr_data[31:LDR_HDR_ZERO_LSB] == {LDR_HDR_ZERO_W{1'b0}});
  assign ldr_hdr_ok = (ldr_hdr_cnt_q == USP_HDR_MAGIC) ? (axrd_ldr_data == USP_IMAGE_MAGIC) :
      (ldr_hdr_cnt_q == USP_HDR_VERSION) ? ldr_hdr_ver_ok :
      (ldr_hdr_cnt_q == USP_HDR_COUNT) ? ((axrd_ldr_data != 32'd0) && (axrd_ldr_data <= LDR_N_MAX)) :
      ((ldr_hdr_c0 <= LDR_C_MAX) && (ldr_hdr_c1 <= LDR_C_MAX));
  // Body: 5 N instruction words, then ceil(C0 / 2) and ceil(C1 / 2) coefficient words.
  assign ldr_body_words = {ldr_n_q, 2'b00} + {2'b00, ldr_n_q} +
      {1'b0, ldr_hdr_c0[10:0] + 11'd1} / 12'd2 + {1'b0, ldr_hdr_c1[10:0] + 11'd1} / 12'd2;

  // Validation of the instruction whose fifth word is on the bus.
  assign ldr_word = {axrd_ldr_data, ldr_asm_q};
  assign ldr_top_end = (ldr_depth_q == 2'd2) ? ldr_end1_q : ldr_end0_q;

  usp_validate #(
      .LINK_MASK(LINK_MASK)
  ) u_validate (
      .ldr_val_word   (ldr_word),
      .ldr_val_index  (ldr_index_q),
      .ldr_val_count  (ldr_n_q),
      .ldr_val_depth  (ldr_depth_q),
      .ldr_val_top_end(ldr_top_end),
      .ldr_val_rsz    (ldr_rsz),
      .val_err_code   (val_err_code)
  );

  // Coefficient buffer and writer: the buffer takes coefficient words, the writer drains
  // one 16-bit half per cycle; MAC1's list starts in a fresh word.
  assign ldr_buf_head = ldr_buf_rd_sel_q ? ldr_buf1_q : ldr_buf0_q;
  assign ldr_wr_count = ldr_wr_mac_q ? ldr_c1_q : ldr_c0_q;
  assign ldr_wr_go = (ldr_st_q == LDR_ST_COEF) && !ldr_stop_now && (ldr_buf_occ_q != 2'd0);
  assign ldr_wr_last = (ldr_wr_k_q + 11'd1 == ldr_wr_count);
  assign ldr_push = ldr_beat && (ldr_st_q == LDR_ST_COEF) && !axrd_ldr_err;
  assign ldr_pop = ldr_wr_go && (ldr_wr_last || ldr_wr_half_q);
  assign ldr_buf_occ_next = ldr_buf_occ_q + {1'b0, ldr_push} - {1'b0, ldr_pop};

  // ------------------------------------------------------------ burst requests
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ldr_ar_req  <= 1'b0;
      ldr_ar_addr <= 32'd0;
      ldr_ar_len  <= 4'd0;
      ldr_out_q   <= 1'b0;
      ldr_addr_q  <= 30'd0;
      ldr_rem_q   <= 12'd0;
      ldr_r_ready <= 1'b0;
    end else begin
      // RREADY is a flop: a beat is taken only when the buffer has a free entry next cycle.
      ldr_r_ready <= (ldr_buf_occ_next != 2'd2) || (ldr_st_q == LDR_ST_STOP);
      if (ldr_st_q == LDR_ST_IDLE && ctrl_load_start) begin
        ldr_addr_q <= ctrl_prog_base[31:2];
        ldr_rem_q  <= LDR_HDR_WORDS;
      end else if (ldr_issue) begin
        ldr_ar_req  <= 1'b1;
        ldr_ar_addr <= {ldr_addr_q, 2'b00};
        ldr_ar_len  <= ldr_len[3:0] - 4'd1;
        ldr_addr_q  <= ldr_addr_q + {25'd0, ldr_len};
        ldr_rem_q   <= ldr_rem_q - {7'd0, ldr_len};
      end else if (ldr_beat && (ldr_st_q == LDR_ST_HDR) && (ldr_hdr_cnt_q == USP_HDR_COEFS) &&
                   !axrd_ldr_err && ldr_hdr_ok) begin
        ldr_rem_q <= ldr_body_words;
      end
      // A request is held until acknowledged, also across an abort.
      if (ldr_ar_req && axrd_ldr_ack) begin
        ldr_ar_req <= 1'b0;
        ldr_out_q  <= 1'b1;
      end else if (axrd_ldr_valid && axrd_ldr_last) begin
        ldr_out_q <= 1'b0;
      end
    end
  end

  // ------------------------------------------------------------ load sequence
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ldr_st_q         <= LDR_ST_IDLE;
      ldr_busy         <= 1'b0;
      ldr_rsz          <= 6'd0;
      ldr_done         <= 1'b0;
      ldr_fail         <= 1'b0;
      ldr_err_code     <= USP_ERR_NONE;
      ldr_err_index    <= 9'd0;
      ldr_abort_q      <= 1'b0;
      ldr_fail_pend_q  <= 1'b0;
      ldr_fail_code_q  <= USP_ERR_NONE;
      ldr_fail_index_q <= 9'd0;
      ldr_hdr_cnt_q    <= 2'd0;
      ldr_n_q          <= 10'd0;
      ldr_c0_q         <= 11'd0;
      ldr_c1_q         <= 11'd0;
      ldr_wcnt_q       <= 3'd0;
      ldr_index_q      <= 9'd0;
      ldr_asm_q        <= 128'd0;
      ldr_depth_q      <= 2'd0;
      ldr_end0_q       <= 9'd0;
      ldr_end1_q       <= 9'd0;
      ldr_imem_wr_en   <= 1'b0;
      ldr_imem_wr_addr <= 9'd0;
      ldr_imem_wr_data <= 160'd0;
      ldr_wr_mac_q     <= 1'b0;
      ldr_wr_k_q       <= 11'd0;
      ldr_wr_half_q    <= 1'b0;
      ldr_coef0_wr_en  <= 1'b0;
      ldr_coef1_wr_en  <= 1'b0;
      ldr_coef_wr_addr <= 10'd0;
      ldr_coef_wr_data <= 16'd0;
    end else begin
      ldr_done        <= 1'b0;
      ldr_fail        <= 1'b0;
      ldr_imem_wr_en  <= 1'b0;
      ldr_coef0_wr_en <= 1'b0;
      ldr_coef1_wr_en <= 1'b0;

      if (ldr_stop_now) begin
        ldr_abort_q <= 1'b1;
        ldr_st_q    <= LDR_ST_STOP;
      end

      case (ldr_st_q)
        LDR_ST_IDLE: begin
          if (ctrl_load_start) begin
            ldr_st_q        <= LDR_ST_HDR;
            ldr_busy        <= 1'b1;
            ldr_rsz         <= 6'd0;
            ldr_err_code    <= USP_ERR_NONE;
            ldr_err_index   <= 9'd0;
            ldr_abort_q     <= 1'b0;
            ldr_fail_pend_q <= 1'b0;
            ldr_hdr_cnt_q   <= 2'd0;
            ldr_wcnt_q      <= 3'd0;
            ldr_index_q     <= 9'd0;
            ldr_depth_q     <= 2'd0;
          end
        end

        LDR_ST_HDR: begin
          if (ldr_beat) begin
            ldr_hdr_cnt_q <= ldr_hdr_cnt_q + 2'd1;
            if (axrd_ldr_err) begin
              ldr_fail_pend_q  <= 1'b1;
              ldr_fail_code_q  <= USP_ERR_LOAD_BUS;
              ldr_fail_index_q <= 9'd0;
              ldr_st_q         <= LDR_ST_STOP;
            end else if (!ldr_hdr_ok) begin
              ldr_fail_pend_q  <= 1'b1;
              ldr_fail_code_q  <= USP_ERR_HEADER;
              ldr_fail_index_q <= 9'd0;
              ldr_st_q         <= LDR_ST_STOP;
            end else if (ldr_hdr_cnt_q == USP_HDR_VERSION) begin
              ldr_rsz <= ldr_hdr_rsz;
            end else if (ldr_hdr_cnt_q == USP_HDR_COUNT) begin
              ldr_n_q <= axrd_ldr_data[9:0];
            end else if (ldr_hdr_cnt_q == USP_HDR_COEFS) begin
              ldr_c0_q      <= ldr_hdr_c0[10:0];
              ldr_c1_q      <= ldr_hdr_c1[10:0];
              ldr_wr_mac_q  <= (ldr_hdr_c0 == 16'd0);
              ldr_wr_k_q    <= 11'd0;
              ldr_wr_half_q <= 1'b0;
              ldr_st_q      <= LDR_ST_INSTR;
            end
          end
        end

        LDR_ST_INSTR: begin
          if (ldr_beat) begin
            if (axrd_ldr_err) begin
              ldr_fail_pend_q  <= 1'b1;
              ldr_fail_code_q  <= USP_ERR_LOAD_BUS;
              ldr_fail_index_q <= 9'd0;
              ldr_st_q         <= LDR_ST_STOP;
            end else if (ldr_wcnt_q != LDR_LAST_WORD) begin
              ldr_asm_q[{ldr_wcnt_q[1:0], 5'd0}+:32] <= axrd_ldr_data;
              ldr_wcnt_q                             <= ldr_wcnt_q + 3'd1;
            end else if (val_err_code != USP_ERR_NONE) begin
              ldr_fail_pend_q  <= 1'b1;
              ldr_fail_code_q  <= val_err_code;
              ldr_fail_index_q <= ldr_index_q;
              ldr_st_q         <= LDR_ST_STOP;
            end else begin
              ldr_imem_wr_en   <= 1'b1;
              ldr_imem_wr_addr <= ldr_index_q;
              ldr_imem_wr_data <= ldr_word;
              ldr_wcnt_q       <= 3'd0;
              ldr_index_q      <= ldr_index_q + 9'd1;
              // Loop stack: pop loops that end here, then push a LOOP that passed.
              if (ldr_word[USP_F_SEQ_LSB+:USP_F_SEQ_OP_W] == USP_SEQ_LOOP) begin
                if (ldr_depth_q == 2'd0) begin
                  ldr_depth_q <= 2'd1;
                  ldr_end0_q  <= ldr_word[USP_F_SEQ_LSB+USP_F_SEQ_END_OFS+:USP_F_SEQ_END_W];
                end else begin
                  ldr_depth_q <= 2'd2;
                  ldr_end1_q  <= ldr_word[USP_F_SEQ_LSB+USP_F_SEQ_END_OFS+:USP_F_SEQ_END_W];
                end
              end else if ((ldr_depth_q == 2'd2) && (ldr_end1_q <= ldr_index_q)) begin
                // the LOOP rule ends an inner loop strictly before its outer one
                ldr_depth_q <= 2'd1;
              end else if ((ldr_depth_q == 2'd1) && (ldr_end0_q <= ldr_index_q)) begin
                ldr_depth_q <= 2'd0;
              end
              if ({1'b0, ldr_index_q} + 10'd1 == ldr_n_q) begin
                ldr_st_q <= ((ldr_c0_q == 11'd0) && (ldr_c1_q == 11'd0)) ? LDR_ST_FIN : LDR_ST_COEF;
              end
            end
          end
        end

        LDR_ST_COEF: begin
          if (ldr_beat && axrd_ldr_err) begin
            ldr_fail_pend_q  <= 1'b1;
            ldr_fail_code_q  <= USP_ERR_LOAD_BUS;
            ldr_fail_index_q <= 9'd0;
            ldr_st_q         <= LDR_ST_STOP;
          end else if (ldr_wr_go) begin
            ldr_coef0_wr_en  <= !ldr_wr_mac_q;
            ldr_coef1_wr_en  <= ldr_wr_mac_q;
            ldr_coef_wr_addr <= ldr_wr_k_q[9:0];
            ldr_coef_wr_data <= ldr_wr_half_q ? ldr_buf_head[31:16] : ldr_buf_head[15:0];
            if (ldr_wr_last) begin
              ldr_wr_k_q    <= 11'd0;
              ldr_wr_half_q <= 1'b0;
              if (!ldr_wr_mac_q && (ldr_c1_q != 11'd0)) begin
                ldr_wr_mac_q <= 1'b1;
              end else begin
                ldr_st_q <= LDR_ST_FIN;
              end
            end else begin
              ldr_wr_k_q    <= ldr_wr_k_q + 11'd1;
              ldr_wr_half_q <= !ldr_wr_half_q;
            end
          end
        end

        LDR_ST_FIN: begin
          // The last memory write lands at the end of this cycle.
          if (!ldr_stop_now) begin
            ldr_done <= 1'b1;
            ldr_busy <= 1'b0;
            ldr_st_q <= LDR_ST_IDLE;
          end
        end

        LDR_ST_STOP: begin
          if (!ldr_ar_req && !ldr_out_q) begin
            ldr_busy <= 1'b0;
            ldr_st_q <= LDR_ST_IDLE;
            if (ldr_fail_pend_q && !ldr_abort_q && !ctrl_load_abort) begin
              ldr_fail      <= 1'b1;
              ldr_err_code  <= ldr_fail_code_q;
              ldr_err_index <= ldr_fail_index_q;
            end
          end
        end

        default: begin
          ldr_st_q <= LDR_ST_IDLE;
          ldr_busy <= 1'b0;
        end
      endcase
    end
  end

  // ------------------------------------------------------------ coefficient buffer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ldr_buf0_q       <= 32'd0;
      ldr_buf1_q       <= 32'd0;
      ldr_buf_wr_sel_q <= 1'b0;
      ldr_buf_rd_sel_q <= 1'b0;
      ldr_buf_occ_q    <= 2'd0;
    end else if (ldr_st_q != LDR_ST_COEF) begin
      ldr_buf_wr_sel_q <= 1'b0;
      ldr_buf_rd_sel_q <= 1'b0;
      ldr_buf_occ_q    <= 2'd0;
    end else begin
      if (ldr_push) begin
        if (ldr_buf_wr_sel_q) begin
          ldr_buf1_q <= axrd_ldr_data;
        end else begin
          ldr_buf0_q <= axrd_ldr_data;
        end
        ldr_buf_wr_sel_q <= !ldr_buf_wr_sel_q;
      end
      if (ldr_pop) begin
        ldr_buf_rd_sel_q <= !ldr_buf_rd_sel_q;
      end
      ldr_buf_occ_q <= ldr_buf_occ_next;
    end
  end

endmodule
