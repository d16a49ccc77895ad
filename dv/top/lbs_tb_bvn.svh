// BvN tables as the schedule tool writes them, for loading into the nodes and for the stand-ins

class lbs_tb_bvn_table;
  int unsigned nodes;
  int unsigned entries;
  int unsigned frame_len;
  int unsigned uses;
  logic [31:0] excluded;
  logic [31:0] signature;
  logic [31:0] words[][];

  function new(int unsigned nodes, int unsigned entries);
    this.nodes = nodes;
    this.entries = entries;
    words = new[nodes];
    foreach (words[i]) words[i] = new[entries];
  endfunction

  function int unsigned weight(int unsigned h);
    return int'(words[0][h][15:0]) + 1;
  endfunction

  function int unsigned id(int unsigned h);
    return int'(words[0][h][31:22]);
  endfunction

  function int unsigned stratum(int unsigned h);
    int unsigned s;
    s = $clog2(weight(h) + 1) - 1;
    return s > 15 ? 15 : s;
  endfunction

  function lbs_tb_bvn_table copy();
    lbs_tb_bvn_table other;
    other = new(nodes, entries);
    other.frame_len = frame_len;
    other.uses = uses;
    other.excluded = excluded;
    other.signature = signature;
    foreach (words[i, h]) other.words[i][h] = words[i][h];
    return other;
  endfunction

  // CRC-32 of {6'b0, ID, WCODE} of every entry, then X and T_b, each four bytes least
  // significant first, with the cell CRC's polynomial, start value and final inversion
  function logic [31:0] crc_signature(int unsigned node);
    logic [31:0] values[$];
    bit   [31:0] crc;
    if (!lbs_tb_crc::ready) lbs_tb_crc::build();
    for (int h = 0; h < int'(entries); h++) begin
      values.push_back({6'b0, words[node][h][31:22], words[node][h][15:0]});
    end
    values.push_back(nodes == 32 ? excluded : excluded & ((32'd1 << nodes) - 1));
    values.push_back(32'(frame_len));
    crc = '1;
    foreach (values[n]) begin
      for (int b = 0; b < 4; b++)
      crc = (crc << 8) ^ lbs_tb_crc::table_msb[crc[31:24]^values[n][8*b+:8]];
    end
    return ~crc;
  endfunction
endclass

// Reads tbl_<stem>.hex: the summary line, then H words per node
function automatic lbs_tb_bvn_table lbs_tb_read_bvn_table(string path, int unsigned nodes);
  int fd;
  string line;
  int unsigned entries;
  int unsigned frame_len;
  int unsigned uses;
  logic [31:0] excluded;
  logic [31:0] signature;
  logic [31:0] flat[];
  lbs_tb_bvn_table loaded;
  fd = $fopen(path, "r");
  if (fd == 0) $fatal(1, "BvN table %s not found", path);
  entries = 0;
  while ($fgets(
      line, fd
  ) != 0) begin
    if ($sscanf(
            line,
            "// H = %d, T_b = %d, W = %d, X = %h, signature %h",
            entries,
            frame_len,
            uses,
            excluded,
            signature
        ) == 5)
      break;
  end
  $fclose(fd);
  if (entries == 0) $fatal(1, "%s has no summary line", path);
  flat = new[nodes * entries];
  $readmemh(path, flat);
  loaded = new(nodes, entries);
  loaded.frame_len = frame_len;
  loaded.uses = uses;
  loaded.excluded = excluded;
  loaded.signature = signature;
  foreach (loaded.words[i, h]) loaded.words[i][h] = flat[i*entries+h];
  for (int i = 0; i < int'(nodes); i++) begin
    if (loaded.crc_signature(i) != signature) begin
      lbs_tb_log::fail("bvn_signature", $sformatf(
                       "%s: node %0d's words give signature %h, the tool wrote %h",
                       path,
                       i,
                       loaded.crc_signature(
                           i
                       ),
                       signature
                       ));
    end
  end
  return loaded;
endfunction
