// Binding of the DMA ring invariant checker
bind bdg_dma bdg_dma_fv_chk #(
    .ADDR_W(AXI_ADDR_WIDTH)
) u_fv_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .base      (ctl.base),
    .size      (ctl.size),
    .tail      (ctl.tail),
    .issue     (issue_ptr),
    .head      (ctl.head),
    .awvalid   (m_axi_awvalid),
    .awaddr    (m_axi_awaddr),
    .awlen     (m_axi_awlen),
    .aw_ring   (u_issue.ring),
    .wdata_load(wdata_load),
    .wdata_idle(wdata_idle)
);
