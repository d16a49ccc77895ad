// BvN tables of the model's tool, for the lbs_top nodes and for the stand-ins

// Table files of the BvN tool: tbl_ holds every node's window words, seq_ starts with H, T_b, W,
// X and the signature, and sched_ and psi_ hold the selector's sequence as a frame schedule
function automatic lbs_tb_bvn_table read_bvn(string kind, int unsigned length, int excluded = -1);
  localparam int unsigned MAX_BVN_FRAME = 4096;
  logic [31:0] head[8192];
  logic [31:0] words[N*1024];
  bit [5:0] rows[N*MAX_BVN_FRAME];
  bit [15:0] psi_words[N*N];
  string stem;
  lbs_tb_bvn_table bvn_table;
  lbs_tb_schedule expanded;
  stem = $sformatf("n%0d_t%0d_bvn_%s", N, length, kind);
  if (excluded >= 0) stem = $sformatf("%s_x%0d", stem, excluded);
  $readmemh(case_file({"seq_", stem, ".hex"}), head);
  if (head[1] != length || length > MAX_BVN_FRAME) $fatal(1, "%s: T_b is %0d", stem, head[1]);
  bvn_table = new(stem, N, head[0]);
  bvn_table.frame_len = head[1];
  bvn_table.excluded = head[3];
  bvn_table.signature = head[4];
  $readmemh(case_file({"tbl_", stem, ".hex"}), words, 0, N * bvn_table.entries - 1);
  foreach (bvn_table.word[i, h]) bvn_table.word[i][h] = words[i*bvn_table.entries+h];

  $readmemh(case_file({"sched_", stem, ".hex"}), rows, 0, N * length - 1);
  $readmemh(case_file({"psi_", stem, ".hex"}), psi_words);
  expanded = new(N, length);
  expanded.bvn = 1;
  for (int i = 0; i < N; i++) begin
    for (int p = 0; p < length; p++) expanded.entry[i][p] = rows[i*length+p];
    for (int k = 0; k < N; k++) expanded.psi[i][k] = psi_words[i*N+k];
  end
  expanded.check_against_psi();
  expanded.find_lags();
  bvn_table.expanded = expanded;
  bvn_table.find_bounds();
  $display("BvN table %s: H = %0d, T_b = %0d, X = %h, signature %h", stem, bvn_table.entries,
           bvn_table.frame_len, bvn_table.excluded, bvn_table.signature);
  return bvn_table;
endfunction

// The stand-ins run the selector's sequence of a BvN table as their frame schedule
task automatic load_bvn_sequence(string kind, int unsigned length);
  lbs_tb_bvn_table bvn_table;
  bvn_table = read_bvn(kind, length);
  schedule  = bvn_table.expanded;
endtask
