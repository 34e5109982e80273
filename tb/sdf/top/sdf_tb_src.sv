// One modulator channel of the sdf_top bench: replays the model-written bitstream
// <+case>/ch<CHANNEL>.hex, one bit per modulator clock, on its own clock (external mode), on
// sdf_mclk_out through the isolator delay (internal mode) or Manchester-coded on mdat alone at its
// own bit rate; clock (line) held, data stuck or a mid-bit transition left out on command.
`timescale 1ns / 1ps
module sdf_tb_src #(
    parameter integer CHANNEL   = 0,
    parameter integer MAX_WORDS = 4096,
    parameter integer PHASE_PS  = 1001   // first own-clock edge; odd: never on a clk edge
) (
    input  logic        mclk_out,        // the block's modulator clock
    input  logic        ext_mode,        // 1: own clock on sdf_mclk_in
    input  logic        fall_active,     // own clock: the modulator acts on the falling edge
    input  logic [31:0] hi_ps,           // own clock high time, ps (even)
    input  logic [31:0] lo_ps,           // own clock low time, ps (even)
    input  logic [31:0] hold_ps,         // data change after the active edge, ps
    input  logic [31:0] iso_ps,          // internal mode: sdf_mclk_out to the modulator, ps
    input  logic        clk_hold,        // clock loss: own clock stops, modulator stops
    input  logic        stuck_en,        // stuck data: the next bits are stuck_val
    input  logic        stuck_val,
    input  logic        manch_mode,      // 1: Manchester code on mdat, mclk_in held low
    input  logic [31:0] manch_bit_ps,    // Manchester bit period, ps (even)
    input  logic        manch_one_rise,  // 1: a 1 is low then high (IEEE 802.3), 0: high then low
    input  logic        manch_skip,      // the next Manchester bit has no mid-bit transition
    output logic        manch_skipped,   // toggles when a skip was sent
    output logic        mdat,
    output logic        mclk_in
);
  logic [31:0] words[0:MAX_WORDS-1];
  integer length;  // bits
  integer bit_index;
  event ext_step;
  event int_step;

  // Reads the hex file (comment lines skipped); a missing or empty file fails.
  initial begin : load
    string dir;
    string path;
    string line;
    integer fd;
    integer count;
    logic [31:0] word;
    if (!$value$plusargs("case=%s", dir)) $fatal(1, "sdf_tb_src: +case=DIR missing");
    path = $sformatf("%s/ch%0d.hex", dir, CHANNEL);
    fd   = $fopen(path, "r");
    if (fd == 0) $fatal(1, "sdf_tb_src: cannot open %s", path);
    count = 0;
    while ($fgets(
        line, fd
    ) > 0) begin
      if (line.len() >= 2 && line.substr(0, 1) == "//") continue;
      if ($sscanf(line, "%h", word) == 1) begin
        if (count >= MAX_WORDS) $fatal(1, "sdf_tb_src: %s too long", path);
        words[count] = word;
        count = count + 1;
      end
    end
    $fclose(fd);
    if (count == 0) $fatal(1, "sdf_tb_src: %s has no words", path);
    length = 32 * count;
  end

  initial begin
    mdat = 1'b0;
    bit_index = 0;
    manch_skipped = 1'b0;
  end

  // The modulator puts out its next bit hold_ps after its active clock edge.
  always @(ext_step or int_step) begin
    if (stuck_en) mdat = stuck_val;
    else mdat = words[bit_index/32][bit_index%32];
    bit_index = (bit_index + 1) % length;
  end

  // Own clock: edges stay on odd picoseconds (odd start, even steps), clear of every clk edge.
  initial begin : own_clock
    integer hold;
    mclk_in = 1'b0;
    #(PHASE_PS / 1000.0);
    forever begin
      if (!ext_mode || manch_mode || clk_hold) begin
        #2.0;
      end else begin
        hold = hold_ps & ~32'd1;
        mclk_in = ~fall_active;  // active edge
        #(hold / 1000.0);
        ->ext_step;
        #((((fall_active ? lo_ps : hi_ps) & ~32'd1) - hold) / 1000.0);
        mclk_in = fall_active;
        #(((fall_active ? hi_ps : lo_ps) & ~32'd1) / 1000.0);
      end
    end
  end

  // Internal mode: sdf_mclk_out rises on a clk edge; the delay is odd, so the data never
  // changes on a clk edge. The bench keeps it under one sdf_mclk_out period.
  always @(posedge mclk_out) begin
    if (!ext_mode && !manch_mode && !clk_hold) begin
      #(((iso_ps + hold_ps) | 32'd1) / 1000.0);
      ->int_step;
    end
  end
  // Manchester: each bit is two half-bit levels, the second the inverse of the first; a skipped
  // transition holds the first level for the whole bit (a decode error at the receiver). Edges
  // stay on odd picoseconds (odd start, even half-bits).
  initial begin : manchester
    integer first_ps;
    logic   value;
    logic   first_level;
    #(PHASE_PS / 1000.0 + 0.5);
    forever begin
      if (!manch_mode || clk_hold) begin
        #2.0;
      end else begin
        if (stuck_en) value = stuck_val;
        else value = words[bit_index/32][bit_index%32];
        bit_index = (bit_index + 1) % length;
        first_level = manch_one_rise ? !value : value;
        first_ps = (manch_bit_ps / 2) & ~32'd1;
        mdat = first_level;
        #(first_ps / 1000.0);
        if (manch_skip) manch_skipped = !manch_skipped;
        else mdat = !first_level;
        #(((manch_bit_ps & ~32'd1) - first_ps) / 1000.0);
      end
    end
  end
endmodule
