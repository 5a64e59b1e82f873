// Reference commit log, read whole at the start of a run

typedef struct {
  bit              trap;
  bit [63:0]       pc;
  bit [31:0]       insn;
  priv_e           priv;
  bit              reg_valid;
  bit              reg_fp;
  bit [4:0]        reg_index;
  bit [63:0]       reg_value;
  bit              mem_valid;
  int unsigned     mem_bytes;
  bit [63:0]       mem_vaddr;
  bit [63:0]       mem_value;
  bit [63:0]       cause;
  bit [63:0]       tval;
  int unsigned     line_number;
  string           text;
} commit_entry_t;

class mln_tb_commit_log;
  commit_entry_t entries[$];
  string path;

  local function void split(string text, ref string tokens[$]);
    int start = -1;
    tokens.delete();
    for (int i = 0; i <= text.len(); i++) begin
      bit space = (i == text.len()) || text.getc(i) == " " || text.getc(i) == "\t"
                  || text.getc(i) == "\n" || text.getc(i) == "\r";
      if (!space && start < 0) start = i;
      if (space && start >= 0) begin
        tokens.push_back(text.substr(start, i - 1));
        start = -1;
      end
    end
  endfunction

  local function bit parse_hex(string text, int unsigned digits, output bit [63:0] value);
    if (text.len() != digits) return 0;
    return $sscanf(text, "%h", value) == 1;
  endfunction

  local function bit parse_line(string text, int unsigned number, output commit_entry_t entry);
    string tokens[$];
    bit [63:0] value;
    commit_entry_t blank;
    entry = blank;
    entry.line_number = number;
    split(text, tokens);
    if (tokens.size() == 0) return 0;
    entry.text = text.substr(0, (text.getc(text.len() - 1) == "\n") ? text.len() - 2 : text.len() - 1);

    if (tokens[0] == "T") begin
      entry.trap = 1;
      return tokens.size() == 4 && parse_hex(tokens[1], 16, entry.pc) && parse_hex(tokens[2], 16, entry.cause)
             && parse_hex(tokens[3], 16, entry.tval);
    end
    if (tokens[0] != "I" || tokens.size() < 4) return 0;
    if (!parse_hex(tokens[1], 16, entry.pc) || !parse_hex(tokens[2], 8, value)) return 0;
    entry.insn = value[31:0];
    if (tokens[3] == "M") entry.priv = PrivM;
    else if (tokens[3] == "S") entry.priv = PrivS;
    else if (tokens[3] == "U") entry.priv = PrivU;
    else return 0;

    for (int i = 4; i < tokens.size(); i++) begin
      int unsigned index;
      int unsigned bytes;
      bit [63:0] address;
      if (tokens[i].getc(0) == "x") begin
        if (entry.reg_valid || $sscanf(tokens[i], "x%d=%h", index, value) != 2 || index == 0 || index > 31)
          return 0;
        entry.reg_valid = 1;
        entry.reg_index = 5'(index);
        entry.reg_value = value;
      end else if (tokens[i].getc(0) == "f") begin
        if (entry.reg_valid || $sscanf(tokens[i], "f%d=%h", index, value) != 2 || index > 31) return 0;
        entry.reg_valid = 1;
        entry.reg_fp = 1;
        entry.reg_index = 5'(index);
        entry.reg_value = value;
      end else if (tokens[i].getc(0) == "m") begin
        if (entry.mem_valid || $sscanf(tokens[i], "m%d@%h=%h", bytes, address, value) != 3) return 0;
        if (bytes != 1 && bytes != 2 && bytes != 4 && bytes != 8) return 0;
        entry.mem_valid = 1;
        entry.mem_bytes = bytes;
        entry.mem_vaddr = address;
        entry.mem_value = value;
      end else return 0;
    end
    return 1;
  endfunction

  // A line that is not understood fails the run, so no check is skipped silently
  function bit load(string path);
    int file;
    string text;
    int unsigned number = 0;
    commit_entry_t entry;
    this.path = path;
    entries.delete();
    file = $fopen(path, "r");
    if (file == 0) begin
      mln_tb_report::error("commit log", $sformatf("cannot open '%s'", path));
      return 0;
    end
    while ($fgets(text, file) > 0) begin
      number++;
      if (text == "\n") continue;
      if (!parse_line(text, number, entry)) begin
        mln_tb_report::error("commit log", $sformatf("%s line %0d not understood: %s", path, number, text));
        $fclose(file);
        return 0;
      end
      entries.push_back(entry);
    end
    $fclose(file);
    if (entries.size() == 0) begin
      mln_tb_report::error("commit log", $sformatf("'%s' is empty", path));
      return 0;
    end
    return 1;
  endfunction
endclass
