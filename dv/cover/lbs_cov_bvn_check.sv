// Cover points of each cause that refuses a BvN table
module lbs_cov_bvn_check
  import lbs_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
    input logic           finish,
    input lbs_bvn_cause_e result
);

  typedef struct packed {
    logic count;
    logic length;
    logic order;
    logic ecc;
  } refused_t;

  refused_t refused;

  always_comb begin
    refused        = '0;
    refused.count  = finish && (result == LBS_BVN_COUNT);
    refused.length = finish && (result == LBS_BVN_LENGTH);
    refused.order  = finish && (result == LBS_BVN_ORDER);
    refused.ecc    = finish && (result == LBS_BVN_ECC);
  end

  covergroup table_refused with function sample (refused_t refused_in);
    count: coverpoint refused_in.count {bins hit = {1};}
    length: coverpoint refused_in.length {bins hit = {1};}
    order: coverpoint refused_in.order {bins hit = {1};}
    ecc: coverpoint refused_in.ecc {bins hit = {1};}
  endgroup

  table_refused causes = new();

  always @(posedge clk) if (rst_n) causes.sample(refused);

endmodule
