// Directory shadow: a monitor bound to every tag/directory interface copies each row
// write; a monitor bound to each bank records its bank index and path, so a row write is
// placed in its bank by the hierarchy alone.

module tb_bank_mon (
    input logic [pyl2_pkg::BANK_W-1:0] bank_id_i
);
  string path;
  initial path = $sformatf("%m");
  always @(posedge tb_top.clk) begin
    // this instance's parent is the bank
    if (!tb_pkg::bank_paths.exists(int'(bank_id_i)))
      tb_pkg::bank_paths[int'(bank_id_i)] = path.substr(0, path.len() - $bits("u_tb_bank_mon") / 8 - 2);
  end
endmodule

module tb_tagdir_mon
  import tb_pkg::*;
(
    input logic                 wr_valid,
    input pyl2_pkg::set_t       wr_set,
    input pyl2_pkg::tag_row_t   wr_row
);
  string path;
  int bank = -1;

  initial begin
    path = $sformatf("%m");
    dir_monitors++;
  end

  function automatic int find_bank();
    foreach (bank_paths[b]) begin
      automatic string p = {bank_paths[b], "."};
      if (path.len() > p.len() && path.substr(0, p.len() - 1) == p) return b;
    end
    return -1;
  endfunction

  function automatic void check_row(input pyl2_pkg::tag_row_t row);
    for (int w = 0; w < NWAYS; w++) begin
      if (row.ways[w].state == pyl2_pkg::L2_INVALID) continue;
      if (row.ways[w].owned && $countones(row.ways[w].sharers) > 1)
        tb_error($sformatf("directory bank %0d set %0d way %0d owned with sharers %b", bank, wr_set, w,
                           row.ways[w].sharers));
      for (int v = w + 1; v < NWAYS; v++)
        if (row.ways[v].state != pyl2_pkg::L2_INVALID && row.ways[v].tag == row.ways[w].tag)
          tb_error($sformatf("directory bank %0d set %0d holds tag %h in ways %0d and %0d", bank, wr_set,
                             row.ways[w].tag, w, v));
    end
  endfunction

  always @(posedge tb_top.clk) begin
    if (tb_top.rst_n && wr_valid) begin
      if (bank < 0) bank = find_bank();
      if (bank < 0) tb_error($sformatf("directory monitor %s: no bank path encloses it", path));
      else begin
        dir_rows[bank*NSETS+int'(wr_set)] = wr_row;
        dir_writes++;
        check_row(wr_row);
      end
    end
  end
endmodule

bind pyl2_tagdir_if tb_tagdir_mon u_tb_tagdir_mon (
    .wr_valid(wr_valid),
    .wr_set  (wr_set),
    .wr_row  (wr_row)
);

bind pyl2_bank tb_bank_mon u_tb_bank_mon (.bank_id_i(bank_id_i));
