// Reduced configurations of the proofs
package lbs_formal_pkg;

  import lbs_pkg::*;

  // Four nodes with one class, the cell buffer cut to eight cells and SECDED left out. With eight
  // classes, more cells or SECDED over the 1,965-bit cell words the proof does not reach a useful
  // depth.
  localparam lbs_cfg_t LBS_CFG_FORMAL_VOQ = '{
      nodes: 4,
      classes: 1,
      voq_cells: 8,
      max_frame: 8,
      bvn_entries: 8,
      egress_chunks: 768,
      max_packet: 2048,
      secded: 1'b0,
      packing: 1'b1
  };

  // Four nodes and eight classes with SECDED left out. The Hamming decode of a context word read
  // back from its RAM makes each step of the proof far slower, and it is covered by unit tests.
  localparam lbs_cfg_t LBS_CFG_FORMAL_REASM = '{
      nodes: 4,
      classes: 8,
      voq_cells: 512,
      max_frame: 64,
      bvn_entries: 64,
      egress_chunks: 768,
      max_packet: 2048,
      secded: 1'b0,
      packing: 1'b1
  };

  // Four nodes and frames of up to eight slots
  localparam lbs_cfg_t LBS_CFG_FORMAL_T8 = '{
      nodes: 4,
      classes: 8,
      voq_cells: 16,
      max_frame: 8,
      bvn_entries: 8,
      egress_chunks: 768,
      max_packet: 2048,
      secded: 1'b1,
      packing: 1'b1
  };

  // Four nodes and BvN tables of up to four entries
  localparam lbs_cfg_t LBS_CFG_FORMAL_BVN = '{
      nodes: 4,
      classes: 1,
      voq_cells: 8,
      max_frame: 8,
      bvn_entries: 4,
      egress_chunks: 768,
      max_packet: 2048,
      secded: 1'b0,
      packing: 1'b0
  };

endpackage
