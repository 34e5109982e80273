// Every output pin of an engine instance P (usp_top), 181 bits in usp_top's port order, for
// the benches' own full-width comparison of the two engines of lsc_usp_pair.
`define LSC_ENGINE_OUT(P) {P.result_valid, P.result_frame_bad, P.result_channel, P.result_sat, \
  P.status_ready, P.status_busy, P.status_err_code, P.status_err_index, P.status_overrun, \
  P.status_sat, P.status_wr_err, P.status_rd_fault, P.m_axi_araddr, P.m_axi_arlen, \
  P.m_axi_arsize, P.m_axi_arburst, P.m_axi_arid, P.m_axi_arlock, P.m_axi_arcache, \
  P.m_axi_arprot, P.m_axi_arvalid, P.m_axi_rready, P.m_axi_awaddr, P.m_axi_awlen, \
  P.m_axi_awsize, P.m_axi_awburst, P.m_axi_awid, P.m_axi_awlock, P.m_axi_awcache, \
  P.m_axi_awprot, P.m_axi_awvalid, P.m_axi_wdata, P.m_axi_wstrb, P.m_axi_wlast, \
  P.m_axi_wvalid, P.m_axi_bready}
