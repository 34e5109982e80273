// All-ones link mask: every read port reaches every FU input and every FU output every
// write port. Runs the same programs bit-identically to the trimmed build.
localparam [32:0] USP_LINK_MASK = {33{1'b1}};
