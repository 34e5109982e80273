// Trimmed link mask: the union of the links that the DCT and FIR programs use.
// Bit layout in usp_defs.vh; tests/model derive the union from the program tables and compare.
// Read links : MAC0.A<-P0 (0, both), MAC1.A<-P0 (8, DCT), MAC1.A<-P2 (10, FIR),
//              ALU.A<-P1 (17, both)
// Write links: WP0<-MAC0 (24), WP1<-MAC1 (28), WP2<-ALU (32), all three used by both
localparam [32:0] USP_LINK_MASK = 33'h1_1102_0501;
