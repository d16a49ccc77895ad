// Random numbers, error accounting and cell helpers of the top-level testbench

// xorshift64*, so that a seed gives the same run in every simulator
class lbs_tb_rand;
  longint unsigned state;

  function new(longint unsigned seed);
    state = seed ^ 64'h9e37_79b9_7f4a_7c15;
    if (state == 0) state = 1;
    void'(next());
  endfunction

  function longint unsigned next();
    state ^= state >> 12;
    state ^= state << 25;
    state ^= state >> 27;
    return state * 64'h2545_f491_4f6c_dd1d;
  endfunction

  // 0 to n - 1
  function int unsigned below(int unsigned n);
    if (n == 0) return 0;
    return int'((next() >> 16) % longint'(n));
  endfunction

  function int unsigned range(int unsigned low, int unsigned high);
    return low + below(high - low + 1);
  endfunction

  function bit percent(int unsigned p);
    return below(100) < p;
  endfunction

  // Probability given in millionths
  function bit ppm(int unsigned p);
    return below(1_000_000) < p;
  endfunction
endclass

// Every check reports here. A self-test of a checker sets expect_errors, so the planted fault is
// counted by kind instead of failing the run.
class lbs_tb_log;
  static int errors = 0;
  static bit expect_errors = 0;
  static int by_kind[string];
  static int printed[string];
  static int print_limit = 10;

  static function void fail(string kind, string message);
    errors++;
    if (by_kind.exists(kind)) by_kind[kind]++;
    else by_kind[kind] = 1;
    if (!printed.exists(kind)) printed[kind] = 0;
    if (printed[kind] < print_limit) begin
      printed[kind]++;
      if (expect_errors) $display("EXPECTED ERROR [%s] %s", kind, message);
      else $error("[%s] %s", kind, message);
    end
  endfunction

  static function int count(string kind);
    return by_kind.exists(kind) ? by_kind[kind] : 0;
  endfunction

  static function void clear();
    errors = 0;
    by_kind.delete();
    printed.delete();
  endfunction

  static function void summary();
    foreach (by_kind[kind]) $display("check %s failed %0d times", kind, by_kind[kind]);
  endfunction
endclass

typedef logic [LBS_CELL_W-1:0] lbs_tb_word_t;

// CRC-32, polynomial 04C11DB7, not reflected, over the cell word from bit 2047 down, with the
// header's CRC field taken as zero
class lbs_tb_crc;
  static bit [31:0] table_msb[256];
  static bit ready = 0;

  static function void build();
    for (int value = 0; value < 256; value++) begin
      bit [31:0] crc;
      crc = 32'(value) << 24;
      for (int b = 0; b < 8; b++) crc = crc[31] ? ((crc << 1) ^ 32'h04c1_1db7) : (crc << 1);
      table_msb[value] = crc;
    end
    ready = 1;
  endfunction

  static function bit [31:0] of_cell(lbs_tb_word_t word);
    bit [31:0] crc;
    if (!ready) build();
    word[127:96] = '0;
    crc = 32'hffff_ffff;
    for (int b = LBS_CELL_BYTES - 1; b >= 0; b--) begin
      crc = (crc << 8) ^ table_msb[crc[31:24]^word[8*b+:8]];
    end
    return ~crc;
  endfunction

  static function lbs_tb_word_t seal(lbs_tb_word_t word);
    word[127:96] = of_cell(word);
    return word;
  endfunction
endclass

// Header and status-cell layouts typed out here from the field tables rather
// than taken from the design's package so that a slip in either shows up
typedef struct packed {
  logic [31:0]     crc;          // 127:96
  logic [3:0][7:0] end_off;      // 95:64, end_off[n] at 71+8n:64+8n
  logic            aborted;      // 63
  logic            starts_pkt;   // 62
  logic [7:0]      valid_bytes;  // 61:54
  logic [1:0]      fence_bit;    // 53:52, the reported pair of peers
  logic [3:0]      fence_peer;   // 51:48, the pair
  logic [5:0]      ends;         // 47:42
  logic [11:0]     seq;          // 41:30
  logic [11:0]     mslot;        // 29:18
  logic [3:0]      epoch;        // 17:14
  logic [2:0]      cls;          // 13:11
  logic [4:0]      dst;          // 10:6
  logic [4:0]      src;          // 5:1
  logic            is_data;      // 0
} lbs_tb_hdr_t;

typedef struct packed {
  logic        bvn_valid;     // 323
  logic [31:0] bvn_sig;       // 322:291
  logic [31:0] fence_vec;     // 290:259
  logic [31:0] rejoin_frame;  // 258:227
  logic        rejoin_valid;  // 226
  logic        reset_flag;    // 225
  logic [1:0]  node_state;    // 224:223
  logic [47:0] epoch_slot;    // 222:175
  logic [3:0]  prev_epoch;    // 174:171
  logic [16:0] switch_len;    // 170:154
  logic [3:0]  switch_epoch;  // 153:150
  logic [31:0] switch_frame;  // 149:118
  logic        switch_armed;  // 117
  logic [3:0]  epoch;         // 116:113
  logic [16:0] frame_len;     // 112:96
  logic [15:0] pos;           // 95:80
  logic [31:0] frame;         // 79:48
  logic [47:0] slot;          // 47:0
} lbs_tb_status_t;

localparam int unsigned LBS_TB_STATUS_BITS = 324;
localparam logic [1:0] LBS_TB_UNLOCKED = 2'd0;
localparam logic [1:0] LBS_TB_SYNCING = 2'd1;
localparam logic [1:0] LBS_TB_IN_SERVICE = 2'd2;

function automatic lbs_tb_hdr_t lbs_tb_header(lbs_tb_word_t word);
  return lbs_tb_hdr_t'(word[127:0]);
endfunction

function automatic lbs_tb_status_t lbs_tb_status(lbs_tb_word_t word);
  return lbs_tb_status_t'(word[128+:LBS_TB_STATUS_BITS]);
endfunction

// The rest of a status cell's payload is zero, but for cioq_on and, in the even cycle, the
// request block in bytes 229 to 239
localparam int unsigned LBS_TB_CIOQ_ON_BIT = 324;
localparam int unsigned LBS_TB_BLOCK_BYTE = 229;

function automatic bit lbs_tb_status_tail_clear(lbs_tb_word_t word, bit odd = 1);
  if (word[128+8*LBS_TB_BLOCK_BYTE-1:128+LBS_TB_CIOQ_ON_BIT+1] != '0) return 0;
  return !odd || word[LBS_CELL_W-1:128+8*LBS_TB_BLOCK_BYTE] == '0;
endfunction

function automatic bit lbs_tb_status_cioq_on(lbs_tb_word_t word);
  return word[128+LBS_TB_CIOQ_ON_BIT];
endfunction

function automatic byte unsigned lbs_tb_payload_byte(lbs_tb_word_t word, int unsigned index);
  return word[LBS_HDR_W+8*index+:8];
endfunction

// The nearest value to near that is congruent to low modulo 2^width
function automatic longint lbs_tb_unwrap(longint unsigned low, int unsigned width, longint near);
  longint span;
  longint value;
  span  = longint'(1) << width;
  value = near - (near % span) + longint'(low);
  if (value < 0) value += span;
  while (value - near > span / 2) value -= span;
  while (near - value > span / 2) value += span;
  return value;
endfunction

function automatic longint lbs_tb_floor_div(longint value, int unsigned n);
  longint d;
  d = longint'(n);
  return value >= 0 ? value / d : -((-value + d - 1) / d);
endfunction

function automatic int unsigned lbs_tb_mod(longint value, int unsigned n);
  longint r;
  r = value % longint'(n);
  if (r < 0) r += n;
  return int'(r);
endfunction

// Appends seen by the probes in every lbs_voq, with the node taken from the instance path
class lbs_tb_append_log;
  typedef struct {
    int unsigned node;
    longint cycle;
    int unsigned qid;
  } append_t;
  static append_t pending[$];

  // The fabric cycle, written by the testbench in the middle of every cycle
  static longint cycle = 0;

  // The node number in a probe's instance path
  static function int node_of(string path);
    for (int n = 0; n + 9 <= path.len(); n++) begin
      if (path.substr(n, n + 8) == "gen_node[") return path.substr(n + 9, path.len() - 1).atoi();
    end
    lbs_tb_log::fail("probe_path", $sformatf("no node number in %s", path));
    return -1;
  endfunction

  static function void record(string path, longint cycle, int unsigned qid);
    append_t entry;
    int node;
    node = node_of(path);
    if (node < 0) return;
    entry.node  = node;
    entry.cycle = cycle;
    entry.qid   = qid;
    pending.push_back(entry);
  endfunction
endclass
