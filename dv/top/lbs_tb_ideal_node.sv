// Behavioral stand-in with the ports of lbs_top, for self-tests of the testbench only
`timescale 1ps / 1ps
module lbs_tb_ideal_node
  import lbs_pkg::*;
  import lbs_tb_pkg::*;
  import lbs_tb_ideal_pkg::*;
#(
    parameter lbs_cfg_t CFG = LBS_CFG_N4,
    parameter int unsigned NODE = 0
) (
    input logic clk,
    input logic rst_n,
    input logic preset_n,

    input  logic [1023:0] s_axis_tdata,
    input  logic [ 127:0] s_axis_tkeep,
    input  logic          s_axis_tlast,
    input  logic [   7:0] s_axis_tuser,
    input  logic          s_axis_tvalid,
    output logic          s_axis_tready,

    output logic [1023:0] m_axis_tdata,
    output logic [ 127:0] m_axis_tkeep,
    output logic          m_axis_tlast,
    output logic [   8:0] m_axis_tuser,
    output logic          m_axis_tvalid,
    input  logic          m_axis_tready,

    output logic [2047:0] fab_tx_data,
    output logic          fab_tx_valid,
    output logic          fab_tx_sos,
    input  logic [2047:0] fab_rx_data,
    input  logic          fab_rx_valid,
    input  logic          fab_rx_sos,

    input  logic [15:0] paddr,
    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [31:0] pwdata,
    input  logic [ 3:0] pstrb,
    input  logic [ 2:0] pprot,
    output logic [31:0] prdata,
    output logic        pready,
    output logic        pslverr,

    output logic irq,

    input logic [63:0] fabric_cycle,
    input logic        flush_request
);

  lbs_tb_ideal_core core;
  lbs_tb_packet sending;
  int unsigned sent_beats;

  // The testbench fills in the schedule row
  initial begin
    core = new(NODE, CFG.nodes, CFG.classes, 8, 1024);
    core.packing = CFG.packing;
    void'($value$plusargs("pack_lat=%d", core.pack_latency));
    void'($value$plusargs("ideal_late=%d", core.late_every));
    void'($value$plusargs("ideal_skip_seq=%d", core.skip_seq_every));
    if ($value$plusargs("ideal_base=%d", core.base)) core.epoch_slot = core.base;
    void'($value$plusargs("ideal_epoch_slot=%d", core.epoch_slot));
    void'($value$plusargs("epoch=%d", core.epoch));
  end

  assign prdata = '0;
  assign pready = 1'b1;
  assign pslverr = 1'b0;
  assign irq = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_axis_tready <= 1'b0;
      fab_tx_valid <= 1'b0;
      fab_tx_sos <= 1'b0;
      fab_tx_data <= '0;
      m_axis_tvalid <= 1'b0;
      m_axis_tdata <= '0;
      m_axis_tkeep <= '0;
      m_axis_tlast <= 1'b0;
      m_axis_tuser <= '0;
      sending = null;
      sent_beats = 0;
    end else begin
      longint cycle;
      longint next;
      cycle = longint'(fabric_cycle);
      next  = cycle + 1;

      if (s_axis_tvalid && s_axis_tready) begin
        core.beat(cycle, s_axis_tdata, s_axis_tkeep, s_axis_tlast, s_axis_tuser);
      end
      if (fab_rx_valid) core.rx_word(cycle, fab_rx_data);
      if (flush_request) core.flush(cycle);
      if (next % 2 == 0) core.match_to(core.slot_of(next));

      s_axis_tready <= 1'b1;
      fab_tx_data <= core.tx_word(next);
      fab_tx_valid <= 1'b1;
      fab_tx_sos <= (next % 2 == 0);

      // Egress, one beat per cycle while tready allows
      if (m_axis_tvalid && m_axis_tready) begin
        sent_beats++;
        if (m_axis_tlast) begin
          sending = null;
          sent_beats = 0;
        end
      end
      if (!m_axis_tvalid || m_axis_tready) begin
        if (sending == null && core.egress.size() != 0) sending = core.egress.pop_front();
        if (sending != null) begin
          logic [1023:0] data;
          logic [ 127:0] keep;
          data = '0;
          keep = '0;
          for (int b = 0; b < LBS_BEAT_BYTES; b++) begin
            int unsigned index;
            index = sent_beats * LBS_BEAT_BYTES + b;
            if (index < sending.data.size()) begin
              data[8*b+:8] = sending.data[index];
              keep[b] = 1'b1;
            end
          end
          m_axis_tdata  <= data;
          m_axis_tkeep  <= keep;
          m_axis_tlast  <= (sent_beats + 1) * LBS_BEAT_BYTES >= sending.data.size();
          m_axis_tuser  <= {1'b0, 3'(sending.cls), 5'(sending.src)};
          m_axis_tvalid <= 1'b1;
        end else begin
          m_axis_tvalid <= 1'b0;
        end
      end
    end
  end

endmodule
