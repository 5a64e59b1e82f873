// Sparse memory kept by line, and the tags of the L2 in front of DRAM

class mln_tb_memory;
  line_data_t lines[line_key_t];

  function void clear();
    lines.delete();
  endfunction

  function void copy(mln_tb_memory source);
    lines = source.lines;
  endfunction

  function line_data_t read_line(line_key_t line);
    if (lines.exists(line)) return lines[line];
    return '0;
  endfunction

  function void write_line(line_key_t line, line_data_t data);
    lines[line] = data;
  endfunction

  function bit [7:0] read_byte(paddr_t address);
    line_data_t data = read_line(address[PaWidth-1:LineOffsetWidth]);
    return data[int'(address[LineOffsetWidth-1:0])*8+:8];
  endfunction

  function void write_byte(paddr_t address, bit [7:0] value);
    line_key_t line = address[PaWidth-1:LineOffsetWidth];
    line_data_t data = read_line(line);
    data[int'(address[LineOffsetWidth-1:0])*8+:8] = value;
    lines[line] = data;
  endfunction

  // Eight bytes from an aligned address
  function bit [63:0] read_word(paddr_t address);
    line_data_t data = read_line(address[PaWidth-1:LineOffsetWidth]);
    return data[int'(address[LineOffsetWidth-1:3])*64+:64];
  endfunction

  function void write_word(paddr_t address, bit [63:0] value, bit [7:0] mask);
    line_key_t line = address[PaWidth-1:LineOffsetWidth];
    line_data_t data = read_line(line);
    int unsigned base = int'(address[LineOffsetWidth-1:3]) * 64;
    for (int b = 0; b < 8; b++) if (mask[b]) data[base+b*8+:8] = value[b*8+:8];
    lines[line] = data;
  endfunction

  // One 64-bit little-endian word a line, the first at base
  function int unsigned load_hex(string path, paddr_t base);
    int file;
    string text;
    bit [63:0] word;
    int unsigned count = 0;
    file = $fopen(path, "r");
    if (file == 0) begin
      mln_tb_report::error("memory", $sformatf("cannot open image '%s'", path));
      return 0;
    end
    while ($fgets(text, file) > 0) begin
      if (text.len() <= 1) continue;
      if ($sscanf(text, "%h", word) != 1) begin
        mln_tb_report::error("memory", $sformatf("image '%s' line %0d not understood", path, count + 1));
        break;
      end
      write_word(base + paddr_t'(count) * 8, word, 8'hFF);
      count++;
    end
    $fclose(file);
    return count;
  endfunction
endclass

// 1 MiB direct-mapped, 64-byte lines
class mln_tb_l2_tags;
  localparam int unsigned Sets = 16384;

  local line_key_t tags[Sets];
  local bit present[Sets];

  function void clear();
    foreach (present[i]) present[i] = 0;
  endfunction

  // True on a hit; the line is installed either way
  function bit access(line_key_t line);
    int unsigned set = int'(line[13:0]);
    bit hit = present[set] && tags[set] == line;
    present[set] = 1;
    tags[set] = line;
    return hit;
  endfunction
endclass
