// ib_mem_image: a program image: bytes by address and symbols. Loaded from the files that
// dv/sw.mk makes from an ELF: <prog>.vmem (objcopy -O verilog, one byte per token, "@addr"
// records) and <prog>.sym (nm output: "addr type name"), or filled by the instruction-stream
// generator.
class ib_mem_image;

  bit [7:0] bytes[bit [31:0]];
  bit [31:0] syms[string];

  function void write8(bit [31:0] addr, bit [7:0] data);
    bytes[addr] = data;
  endfunction

  function void write16(bit [31:0] addr, bit [15:0] data);
    write8(addr, data[7:0]);
    write8(addr + 1, data[15:8]);
  endfunction

  function void write32(bit [31:0] addr, bit [31:0] data);
    for (int i = 0; i < 4; i++) write8(addr + i, data[8*i+:8]);
  endfunction

  function bit [31:0] read32(bit [31:0] addr);
    bit [31:0] w = '0;
    for (int i = 0; i < 4; i++) begin
      if (bytes.exists(addr + i)) w[8*i+:8] = bytes[addr+i];
    end
    return w;
  endfunction

  function bit has_sym(string name);
    return syms.exists(name);
  endfunction

  function bit [31:0] sym(string name);
    if (!syms.exists(name)) $fatal(1, "ib_mem_image: no symbol %s", name);
    return syms[name];
  endfunction

  // Reads an objcopy verilog file; returns 0 when the file cannot be read.
  function bit load_vmem(string path);
    int           fd = $fopen(path, "r");
    string        line;
    bit    [31:0] addr = '0;
    if (fd == 0) return 1'b0;
    while ($fgets(
        line, fd
    ) > 0) begin
      int pos = 0;
      while (pos < line.len()) begin
        string tok;
        int    start;
        while (pos < line.len() && (line[pos] == " " || line[pos] == "\n" || line[pos] == "\r"
                                    || line[pos] == "\t"))
        pos++;
        start = pos;
        while (pos < line.len() && !(line[pos] == " " || line[pos] == "\n" || line[pos] == "\r"
                                     || line[pos] == "\t"))
        pos++;
        if (pos == start) break;
        tok = line.substr(start, pos - 1);
        if (tok[0] == "@") begin
          addr = tok.substr(1, tok.len() - 1).atohex();
        end else begin
          write8(addr, 8'(tok.atohex()));
          addr++;
        end
      end
    end
    $fclose(fd);
    return 1'b1;
  endfunction

  // Reads nm output ("addr type name" per line); returns 0 when the file cannot be read.
  function bit load_syms(string path);
    int    fd = $fopen(path, "r");
    string line;
    if (fd == 0) return 1'b0;
    while ($fgets(
        line, fd
    ) > 0) begin
      string a;
      string t;
      string n;
      if ($sscanf(line, "%s %s %s", a, t, n) == 3) syms[n] = a.atohex();
    end
    $fclose(fd);
    return 1'b1;
  endfunction

endclass : ib_mem_image
