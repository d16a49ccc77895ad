// Cover points of reassembly: gaps, aborted packets, SECDED, and a purged source resuming
module lbs_cov_reasm
  import lbs_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    input logic          out_valid,
    input lbs_out_cell_t out_cell,
    input logic          purge_valid,
    input lbs_purge_t    purge,
    input lbs_reasm_ev_t ev
);

  covergroup reasm_events with function sample (lbs_reasm_ev_t event_in);
    gap: coverpoint event_in.gap {bins hit = {1};}
    lost_cells: coverpoint (event_in.lost_cells != '0) {bins hit = {1};}
    lost_pkts: coverpoint (event_in.lost_pkts != '0) {bins hit = {1};}
    aborted: coverpoint (event_in.aborted != '0) {bins hit = {1};}
    purged: coverpoint event_in.purged {bins hit = {1};}
    ctx_sec: coverpoint event_in.ctx_sec {bins hit = {1};}
    ctx_ded: coverpoint event_in.ctx_ded {bins hit = {1};}
  endgroup

  reasm_events events = new();

  always @(posedge clk) if (rst_n) events.sample(ev);

  // Sources purged and not yet seen starting a packet again. A cell in the cycle of its own
  // source's purge is handled before the purge, so it does not count as the resume.
  logic [LBS_MAX_NODES-1:0] waiting;
  logic                     source_purge;
  logic                     resume;

  always_comb begin
    source_purge = purge_valid;
    resume = out_valid && waiting[out_cell.src] && out_cell.desc.starts_pkt;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting <= '0;
    end else begin
      if (resume) waiting[out_cell.src] <= 1'b0;
      if (purge_valid) waiting[purge.src] <= 1'b1;
    end
  end

  covergroup purge_resume with function sample (logic purge_in, logic resume_in);
    source_purged: coverpoint purge_in {bins hit = {1};}
    packet_start_after_purge: coverpoint resume_in {bins hit = {1};}
  endgroup

  purge_resume purges = new();

  always @(posedge clk) if (rst_n) purges.sample(source_purge, resume);

endmodule
