// Sensor front end model: keeps each channel's frame slot (cfg_in_base + c * stride) filled
// with the frame its next fetch must see. A slot is refilled only after the engine's fetch of it
// has completed, so the k-th fetch of channel c always reads frame k (mod F) of channel c.
// Also checks that fetch n reads the slot of channel n mod C (specification sections 9, 10).
module usp_sensor #(
    parameter integer MAX_WORDS = 8 * 64 * 16
) (
    input  logic         clk,
    input  logic         rst_n,
    // observed AR channel
    input  logic         m_axi_arvalid,
    input  logic         m_axi_arready,
    input  logic [ 31:0] m_axi_araddr,
    // completed read bursts from the memory model
    input  logic         rd_burst_done,
    input  logic         rd_burst_is_fetch,
    input  logic [ 31:0] rd_burst_addr,
    // backdoor slot writes into the memory model
    output logic         bd_wr_en,
    output logic [ 31:0] bd_wr_addr,
    output logic [511:0] bd_wr_data
);
  // ------------------------------------------------------------ configuration
  logic [31:0] in_base;
  logic [31:0] stride;
  logic [31:0] img_lo;  // byte range of the program image: reads there are loader bursts
  logic [31:0] img_hi;
  integer channels;
  integer frames;
  // number of the run's first fetch with an AR: the fetches before it are cancelled (a tick in
  // the frame-0 start cycle cancels fetch 0, specification sections 6.8 and 9)
  integer fetch_first;
  logic [31:0] frame_words[0:MAX_WORDS-1];  // frames.hex: channel c, frame f at (c*F + f)*16

  // ------------------------------------------------------------ state
  integer fetch_ar_count;
  integer fetch_done_count;
  integer fill_left;  // slots still to be written by a restart
  integer fill_next;
  integer checks;

  // slot address of channel c
  function automatic logic [31:0] slot_addr(input integer channel);
    slot_addr = in_base + channel * stride;
  endfunction

  // 16 beat words of fetch number n (channel n mod C, frame (n div C) mod F)
  function automatic logic [511:0] fetch_data(input integer fetch_no);
    integer ch;
    integer fr;
    integer i;
    logic [511:0] data;
    ch = fetch_no % channels;
    fr = (fetch_no / channels) % frames;
    for (i = 0; i < 16; i = i + 1) data[32*i+:32] = frame_words[(ch*frames+fr)*16+i];
    fetch_data = data;
  endfunction

  // New engine run: fetch numbering starts again and every slot gets the frame of its first
  // fetch from fetch_first on.
  task automatic restart();
    fetch_ar_count = fetch_first;
    fetch_done_count = fetch_first;
    fill_next = fetch_first;
    fill_left = (stride == 0) ? 1 : channels;
  endtask

  function automatic logic busy();
    busy = fill_left != 0;
  endfunction

  initial begin
    in_base = 0;
    stride = 0;
    img_lo = 0;
    img_hi = 0;
    channels = 1;
    frames = 1;
    fetch_first = 0;
    checks = 0;
    fetch_ar_count = 0;
    fetch_done_count = 0;
    fill_left = 0;
    fill_next = 0;
  end

  always @(posedge clk or negedge rst_n) begin
    integer next_fetch;
    logic   is_fetch;
    if (!rst_n) begin
      bd_wr_en   <= 1'b0;
      bd_wr_addr <= 32'd0;
      bd_wr_data <= 512'd0;
      fetch_ar_count   = fetch_first;
      fetch_done_count = fetch_first;
    end else begin
      bd_wr_en <= 1'b0;
      is_fetch = !(m_axi_araddr >= img_lo && m_axi_araddr < img_hi);
      if (m_axi_arvalid && m_axi_arready && is_fetch) begin
        if (m_axi_araddr != slot_addr(fetch_ar_count % channels))
          $fatal(
              1,
              "usp_sensor: fetch %0d reads 0x%08h, channel %0d slot is 0x%08h",
              fetch_ar_count,
              m_axi_araddr,
              fetch_ar_count % channels,
              slot_addr(
                  fetch_ar_count % channels
              )
          );
        fetch_ar_count = fetch_ar_count + 1;
        checks = checks + 1;
      end
      if (fill_left != 0) begin
        // initial contents: slot c holds the first fetch of channel c from fetch_first on
        // (stride 0: one shared slot holds fetch fetch_first)
        bd_wr_en   <= 1'b1;
        bd_wr_addr <= slot_addr(fill_next % channels);
        bd_wr_data <= fetch_data(fill_next);
        fill_next = fill_next + 1;
        fill_left = fill_left - 1;
      end else if (rd_burst_done && rd_burst_is_fetch) begin
        // the slot just read is next read by fetch n + C (or n + 1 when all slots alias)
        next_fetch = fetch_done_count + ((stride == 0) ? 1 : channels);
        bd_wr_en   <= 1'b1;
        bd_wr_addr <= rd_burst_addr;
        bd_wr_data <= fetch_data(next_fetch);
        fetch_done_count = fetch_done_count + 1;
      end
    end
  end

endmodule
