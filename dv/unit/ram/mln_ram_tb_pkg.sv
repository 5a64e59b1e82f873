// Shared state of the RAM wrapper test

package mln_ram_tb_pkg;

  // Hierarchical name of every macro model, entered at time zero
  string macro_paths[$];

  int unsigned errors = 0;

  function automatic int unsigned macros_under(string scope);
    int unsigned count = 0;
    string prefix = {scope, "."};
    foreach (macro_paths[index]) begin
      if (macro_paths[index].len() > prefix.len() && macro_paths[index].substr(
              0, prefix.len() - 1
          ) == prefix) begin
        count++;
      end
    end
    return count;
  endfunction

endpackage
