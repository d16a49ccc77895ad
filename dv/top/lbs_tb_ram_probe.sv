// Bit flips in the storage of a RAM wrapper, reached by a probe bound into every wrapper
`timescale 1ps / 1ps
package lbs_tb_ram_pkg;

  localparam int unsigned RAM_PROBE_W = 512;

  // One RAM's storage as the probe inside it sees it
  virtual class lbs_tb_ram_handle;
    string path;
    pure virtual function int unsigned depth();
    pure virtual function int unsigned width();
    pure virtual function logic [RAM_PROBE_W-1:0] peek(int unsigned index);
    pure virtual function void flip(int unsigned index, int unsigned bit_index);
  endclass

  class lbs_tb_ram_registry;
    static lbs_tb_ram_handle rams[$];

    // Node number of a path below gen_node[n], -1 for none
    static function int node_of(string path);
      for (int n = 0; n + 9 <= path.len(); n++) begin
        if (path.substr(n, n + 8) == "gen_node[") return path.substr(n + 9, path.len() - 1).atoi();
      end
      return -1;
    endfunction

    // The RAMs of one node with the given shape
    static function void find(int node, int unsigned depth, int unsigned width,
                              ref lbs_tb_ram_handle found[$]);
      found.delete();
      foreach (rams[n]) begin
        if (node_of(
                rams[n].path
            ) == node && rams[n].depth() == depth && rams[n].width() == width) begin
          found.push_back(rams[n]);
        end
      end
    endfunction
  endclass

endpackage

// The names below gen_flops are those of the wrapper's flop array, which the simulation build
// uses for every RAM. The probe reaches them by upward name reference from the bound instance.
module lbs_tb_ram_probe;
  import lbs_tb_ram_pkg::*;

  class probe_handle extends lbs_tb_ram_handle;
    virtual function int unsigned depth();
      return $size(gen_flops.mem_q);
    endfunction

    virtual function int unsigned width();
      return $bits(gen_flops.mem_q[0]);
    endfunction

    virtual function logic [RAM_PROBE_W-1:0] peek(int unsigned index);
      return RAM_PROBE_W'(gen_flops.mem_q[index]);
    endfunction

    virtual function void flip(int unsigned index, int unsigned bit_index);
      gen_flops.mem_q[index][bit_index] = !gen_flops.mem_q[index][bit_index];
    endfunction
  endclass

  initial begin
    probe_handle handle;
    handle = new();
    handle.path = $sformatf("%m");
    lbs_tb_ram_registry::rams.push_back(handle);
  end

endmodule
