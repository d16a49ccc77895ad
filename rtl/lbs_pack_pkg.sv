// Types passed between the stages of the packer.
package lbs_pack_pkg;

  import lbs_pkg::*;

  localparam int unsigned PACK_FILL_W = 8;  // byte offset in a cell, 0 to 239
  localparam int unsigned PACK_POS_W = 9;  // offset plus a beat, up to 367
  localparam int unsigned PACK_NBYTES_W = 8;  // bytes of a beat, 1 to 128
  localparam int unsigned PACK_OPEN_ENDS = LBS_MAX_ENDS - 1;  // a fourth end closes the cell
  localparam int unsigned PACK_END_IDX_W = $clog2(LBS_MAX_ENDS);
  localparam int unsigned PACK_SPILL_W = 8;  // bytes carried into the next cell, 0 to 128

  typedef enum logic [1:0] {
    PACK_OP_NONE  = 2'd0,
    PACK_OP_BEAT  = 2'd1,
    PACK_OP_FLUSH = 2'd2
  } pack_op_e;

  // Where the merge takes the open cell from
  typedef enum logic [1:0] {
    PACK_BASE_ZERO = 2'd0,
    PACK_BASE_WORK = 2'd1,
    PACK_BASE_RAM  = 2'd2
  } pack_base_e;

  // Beat after admission, length limit and keep checks
  typedef struct packed {
    logic                     first;
    logic                     last;
    logic                     abort_end;
    logic                     short_cell;  // cells close at 229 bytes
    logic [PACK_NBYTES_W-1:0] nbytes;
  } pack_beat_t;

  // Descriptor part kept with an open cell
  typedef struct packed {
    logic                                          starts_pkt;
    logic [PACK_OPEN_ENDS-1:0][LBS_BYTE_IDX_W-1:0] end_off;
  } pack_open_desc_t;

  // One control decision, from the queue-state stage to the datapath
  typedef struct packed {
    pack_op_e                  kind;
    logic [LBS_QUEUE_W-1:0]    qid;
    pack_base_e                base;
    logic                      starts_pkt;   // for a cell opened by this beat at offset 0
    logic [PACK_FILL_W-1:0]    fill;         // first free byte before the op
    logic [PACK_POS_W-1:0]     end_pos;      // fill plus the beat's bytes
    logic                      complete;     // the beat closes the cell
    logic                      spill;        // bytes run into the next cell
    logic                      spill_close;  // that cell closes too, one cycle later
    logic                      writeback;    // the open cell goes back to the RAM
    logic                      end_here;     // packet end in this cell
    logic [PACK_END_IDX_W-1:0] end_idx;      // ends already in the open cell
    logic                      open_starts;  // the open cell starts with a packet
    logic                      end_spill;    // packet end in the next cell
    logic                      abort_end;
    logic [LBS_BYTE_IDX_W-1:0] close_bytes;  // valid bytes of the closing cell
    logic [2:0]                close_ends;
    logic                      short_cell;   // the cell closes at 229 bytes
    logic                      long_close;   // a long cell closes and the beat starts the next
    logic                      next_starts;  // the next cell starts with a packet
    logic [PACK_SPILL_W-1:0]   spill_bytes;  // bytes of the next cell
  } pack_ctl_t;

endpackage
