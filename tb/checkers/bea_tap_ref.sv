// Reference of the AXI tap's bookkeeping (band-energy alarm specification, section 4.4 and
// 10.3), written from the specification for the tap checker and its proof: burst opens, the
// outstanding flag, tracking, overlaps abandoning the outstanding burst, slot to channel, beats
// taken, bad-burst rules and the span's settings; its ref_*_q outputs are what bea_axitap must
// show.
module bea_tap_ref (
    input  logic        clk,
    input  logic        rst_n,
    input  logic [31:0] tap_awaddr,
    input  logic [ 7:0] tap_awlen,
    input  logic [ 2:0] tap_awsize,
    input  logic [ 1:0] tap_awburst,
    input  logic [ 3:0] tap_awid,
    input  logic        tap_awvalid,
    input  logic        tap_awready,
    input  logic [31:0] tap_wdata,
    input  logic [ 3:0] tap_wstrb,
    input  logic        tap_wlast,
    input  logic        tap_wvalid,
    input  logic        tap_wready,
    input  logic [ 1:0] tap_bresp,
    input  logic [ 3:0] tap_bid,
    input  logic        tap_bvalid,
    input  logic        tap_bready,
    input  logic [ 7:0] regs_en,
    input  logic [ 7:0] regs_src,
    input  logic        regs_tap_en,
    input  logic [25:0] regs_tap_base,
    input  logic [25:0] regs_tap_stride,
    input  logic [ 3:0] regs_tap_chans,
    output logic        ref_tok_valid_q,
    output logic        ref_tok_close_q,
    output logic [ 3:0] ref_tok_idx_q,
    output logic [15:0] ref_tok_x0_q,
    output logic [15:0] ref_tok_x1_q,
    output logic [ 2:0] ref_tok_chan_q,
    output logic        ref_tok_bad_q,
    output logic        ref_tok_ok_q,
    output logic        ref_outside_q,
    output logic        ref_overlap_q,
    output logic        ref_stray_q,
    output logic        ref_take,           // this cycle's W handshake is taken and summed
    output logic        ref_tok_abandon_q,  // with close: an overlap abandoned the burst
    output logic        ref_out_q           // a burst opened and not yet answered
);
  logic [25:0] slot_q[0:7];
  // stage 1: the beat or B registered at its edge; the token flops follow one edge later
  // (section 10.3: a token at w + 1 for a beat at w, the close at b + 1 for a B at b)
  logic s1_tok_valid_q;
  logic s1_tok_close_q;
  logic [3:0] s1_tok_idx_q;
  logic [15:0] s1_tok_x0_q;
  logic [15:0] s1_tok_x1_q;
  logic [2:0] s1_tok_chan_q;
  logic s1_tok_bad_q;
  logic s1_tok_ok_q;
  logic s1_tok_abandon_q;
  logic aw_seen_q;  // the AWVALID in view has opened
  logic trk_q;  // a tracked burst waits for its B (or an overlap that abandons it)
  logic wopen_q;  // it takes W beats
  logic use_q;  // it is in a slot
  logic [2:0] chan_q;
  logic bad_q;
  logic ok_q;
  logic wlast_q;  // its WLAST has been taken
  logic [4:0] beat_q;  // beats taken, saturating at 17

  logic open;
  logic answer;
  logic stray;
  logic overlap;
  logic abandon;
  logic ab_close;
  logic trk_open;
  logic w_hs;
  logic b_hs;
  logic [7:0] hit;
  logic in_slot;
  logic [2:0] hit_chan;
  logic taking;
  logic [4:0] beat_n;
  logic cur_use;
  logic [2:0] cur_chan;
  logic cur_bad;
  logic cur_ok;
  logic span_ok;
  logic beat_bad;
  logic close;
  logic close_bad;

  assign open = tap_awvalid && !aw_seen_q;
  assign w_hs = tap_wvalid && tap_wready;
  assign b_hs = tap_bvalid && tap_bready;
  // "outstanding" is taken before the cycle; one flag, so a B answers whatever opened before it
  assign answer = b_hs && ref_out_q;
  assign stray = b_hs && !ref_out_q;
  assign overlap = open && ref_out_q;
  // a burst that opens is tracked unless a B answers the outstanding one in its opening cycle
  assign trk_open = open && !answer;
  // an overlap with no B in its cycle abandons the outstanding burst; a tracked one in a slot
  // closes with ok = 0 at o + 1, on the abandoned burst's channel
  assign abandon = overlap && !b_hs;
  assign ab_close = abandon && trk_q && use_q;

  // lowest channel c < TAP_CHANS whose slot holds the address
  always_comb begin
    integer c;
    hit = 8'd0;
    for (c = 0; c < 8; c = c + 1) hit[c] = (c < regs_tap_chans) && (tap_awaddr[31:6] == slot_q[c]);
    in_slot  = hit != 8'd0;
    hit_chan = 3'd0;
    for (c = 7; c >= 0; c = c - 1) if (hit[c]) hit_chan = c[2:0];
  end

  // the burst this cycle's beat and B belong to (opening now, or tracked)
  assign cur_use = trk_open ? in_slot : use_q;
  assign cur_chan = trk_open ? hit_chan : chan_q;
  assign span_ok = regs_tap_en && regs_en[cur_chan] && regs_src[cur_chan];
  // a tracked overlap is bad (its W beats may be the older burst's)
  assign cur_bad = trk_open ? (tap_awlen != 8'd15 || tap_awsize != 3'd2 || tap_awburst != 2'd1 ||
                               tap_awid != 4'd0 || tap_awaddr[5:0] != 6'd0 || overlap) : bad_q;
  assign cur_ok = (trk_open ? 1'b1 : ok_q) && span_ok;
  assign taking = w_hs && (trk_open || (trk_q && wopen_q));
  assign beat_n = trk_open ? 5'd0 : beat_q;
  assign ref_take = taking && cur_use && beat_n < 5'd16;
  assign beat_bad = taking && (tap_wstrb != 4'hF || (tap_wlast && beat_n != 5'd15) ||
                               (!tap_wlast && beat_n == 5'd15));
  assign close = answer && trk_q;
  // B before WLAST, including a WLAST in the B's own cycle
  assign close_bad = cur_bad || beat_bad || !wlast_q || tap_bresp != 2'd0 || tap_bid != 4'd0;

  always_ff @(posedge clk or negedge rst_n) begin
    integer c;
    if (!rst_n) begin
      for (c = 0; c < 8; c = c + 1) slot_q[c] <= 26'd0;
      aw_seen_q <= 1'b0;
      ref_out_q <= 1'b0;
      trk_q <= 1'b0;
      wopen_q <= 1'b0;
      use_q <= 1'b0;
      chan_q <= 3'd0;
      bad_q <= 1'b0;
      ok_q <= 1'b0;
      wlast_q <= 1'b0;
      beat_q <= 5'd0;
      s1_tok_valid_q <= 1'b0;
      s1_tok_close_q <= 1'b0;
      s1_tok_idx_q <= 4'd0;
      s1_tok_x0_q <= 16'd0;
      s1_tok_x1_q <= 16'd0;
      s1_tok_chan_q <= 3'd0;
      s1_tok_bad_q <= 1'b0;
      s1_tok_ok_q <= 1'b0;
      s1_tok_abandon_q <= 1'b0;
      ref_tok_valid_q <= 1'b0;
      ref_tok_close_q <= 1'b0;
      ref_tok_idx_q <= 4'd0;
      ref_tok_x0_q <= 16'd0;
      ref_tok_x1_q <= 16'd0;
      ref_tok_chan_q <= 3'd0;
      ref_tok_bad_q <= 1'b0;
      ref_tok_ok_q <= 1'b0;
      ref_tok_abandon_q <= 1'b0;
      ref_outside_q <= 1'b0;
      ref_overlap_q <= 1'b0;
      ref_stray_q <= 1'b0;
    end else begin
      for (c = 0; c < 8; c = c + 1) slot_q[c] <= regs_tap_base + c[25:0] * regs_tap_stride;
      aw_seen_q <= tap_awvalid && !tap_awready;
      // a burst opening in the cycle of a B stays outstanding for the next B
      if (open) ref_out_q <= 1'b1;
      else if (answer) ref_out_q <= 1'b0;
      ref_outside_q <= trk_open && !in_slot && regs_tap_en;
      ref_overlap_q <= overlap && regs_tap_en;
      ref_stray_q <= stray && regs_tap_en;
      s1_tok_valid_q <= ref_take;
      s1_tok_close_q <= (close && use_q) || ab_close;
      s1_tok_abandon_q <= ab_close;
      ref_tok_valid_q <= s1_tok_valid_q;
      ref_tok_close_q <= s1_tok_close_q;
      ref_tok_idx_q <= s1_tok_idx_q;
      ref_tok_x0_q <= s1_tok_x0_q;
      ref_tok_x1_q <= s1_tok_x1_q;
      ref_tok_chan_q <= s1_tok_chan_q;
      ref_tok_bad_q <= s1_tok_bad_q;
      ref_tok_ok_q <= s1_tok_ok_q;
      ref_tok_abandon_q <= s1_tok_abandon_q;
      if (ref_take) begin
        s1_tok_idx_q <= beat_n[3:0];
        s1_tok_x0_q  <= tap_wdata[15:0];
        s1_tok_x1_q  <= tap_wdata[31:16];
      end
      // a token in an abandoning overlap's opening cycle rides with the close: the closing
      // burst's channel
      if (ab_close) s1_tok_chan_q <= chan_q;
      else if (ref_take || (close && use_q)) s1_tok_chan_q <= cur_chan;
      if (close && use_q) begin
        s1_tok_bad_q <= close_bad;
        s1_tok_ok_q  <= cur_ok;
      end else if (ab_close) begin
        // bad from the abandoned burst's opening and beats only (unused: ok = 0)
        s1_tok_bad_q <= bad_q;
        s1_tok_ok_q  <= 1'b0;
      end
      if (trk_open) begin
        trk_q   <= 1'b1;
        wopen_q <= !(taking && tap_wlast);
        use_q   <= in_slot;
        chan_q  <= hit_chan;
        bad_q   <= cur_bad || beat_bad;
        ok_q    <= span_ok;
        wlast_q <= taking && tap_wlast;
        beat_q  <= {4'd0, taking};
      end else if (trk_q) begin
        if (close) begin
          trk_q   <= 1'b0;
          wopen_q <= 1'b0;
        end else if (taking && tap_wlast) begin
          wopen_q <= 1'b0;
        end
        if (taking) begin
          bad_q <= bad_q || beat_bad;
          if (beat_q != 5'd17) beat_q <= beat_q + 5'd1;
          if (tap_wlast) wlast_q <= 1'b1;
        end
        ok_q <= cur_ok;
      end
    end
  end
endmodule
