// Behavioral stand-in node i, inside the node generate loop
initial begin
  wait (objects_ready);
  node.core.frame_len = schedule.frame_len;
  node.core.strict = strict_classes;
  node.core.quantum = quantum;
  node.core.table_row = new[schedule.frame_len];
  if (cioq != null) node.core.cioq = cioq;
  if (cioq != null || stand_ins_timed) node.core.timebase = timebase;
  for (int p = 0; p < schedule.frame_len; p++) node.core.table_row[p] = schedule.entry[i][p];
  if (bvn_cold != null) begin
    int odd_one;
    node.core.bvn_valid = 1;
    node.core.bvn_sig   = bvn_cold.signature;
    // One stand-in may send a signature with its lowest bit flipped, as from a table loaded wrong
    if ($value$plusargs("odd_signature=%d", odd_one) && odd_one == i) node.core.bvn_sig[0] ^= 1'b1;
  end
end

lbs_tb_ideal_node #(
    .CFG (CFG),
    .NODE(i)
) node (
    .fabric_cycle(cycle_count),
    .flush_request(flush_request),
    .clk(clk),
    .rst_n(node_rst_n[i]),
    .preset_n(preset_n),
    .s_axis_tdata(ingress_if.tdata),
    .s_axis_tkeep(ingress_if.tkeep),
    .s_axis_tlast(ingress_if.tlast),
    .s_axis_tuser(ingress_if.tuser),
    .s_axis_tvalid(ingress_if.tvalid),
    .s_axis_tready(ingress_if.tready),
    .m_axis_tdata(egress_if.tdata),
    .m_axis_tkeep(egress_if.tkeep),
    .m_axis_tlast(egress_if.tlast),
    .m_axis_tuser(egress_if.tuser),
    .m_axis_tvalid(egress_if.tvalid),
    .m_axis_tready(egress_if.tready),
    .fab_tx_data(tx_data[i]),
    .fab_tx_valid(tx_valid[i]),
    .fab_tx_sos(tx_sos[i]),
    .fab_rx_data(rx_data[i]),
    .fab_rx_valid(rx_valid[i]),
    .fab_rx_sos(rx_sos[i]),
    .paddr(apb_if.paddr),
    .psel(apb_if.psel),
    .penable(apb_if.penable),
    .pwrite(apb_if.pwrite),
    .pwdata(apb_if.pwdata),
    .pstrb(apb_if.pstrb),
    .pprot(apb_if.pprot),
    .prdata(apb_if.prdata),
    .pready(apb_if.pready),
    .pslverr(apb_if.pslverr),
    .irq(irq[i])
);

// A dead peer masked at the stand-in, as its own fence would
always @(stand_ins_masked) foreach (stand_ins_down[p]) if (stand_ins_down[p]) node.core.down[p] = 1;
