// ib_tcm_loader: backdoor loader of the ITCM and DTCM RAM models. Encodes every 32-bit word with
// the testbench's own SECDED model and writes the 39-bit word through ib_tcm_bd_if (which holds
// the hierarchical paths). The same bytes go to the reference model's memory, and bytes outside
// both TCMs to the AXI memory model. clear() fills a TCM with zero words (valid check bits), in
// the RAM and in the model, so that no read meets an unwritten word.
class ib_tcm_loader;

  virtual ib_tcm_bd_if       bd;
  ib_secded_model            ecc;
  ib_axi_mem_pkg::ib_axi_mem axi_mem;
  ib_pkg::ib_cfg_t           cfg;
  bit                        to_model = 1'b1;  // mirror every write into the reference model

  int unsigned               ref_inst = 0;  // reference-model instance (ib_env_pkg::ib_ref_enter)

  function new(virtual ib_tcm_bd_if bd, ib_pkg::ib_cfg_t cfg, ib_axi_mem_pkg::ib_axi_mem axi_mem);
    this.bd      = bd;
    this.cfg     = cfg;
    this.axi_mem = axi_mem;
    ecc          = new();
  endfunction

  // TCM (0 ITCM, 1 DTCM) holding addr, or -1.
  function int tcm_of(bit [31:0] addr);
    if (addr >= cfg.ItcmBase && addr - cfg.ItcmBase < cfg.ItcmBytes) return 0;
    if (addr >= cfg.DtcmBase && addr - cfg.DtcmBase < cfg.DtcmBytes) return 1;
    return -1;
  endfunction

  function bit [31:0] tcm_base(int tcm);
    return (tcm == 0) ? cfg.ItcmBase : cfg.DtcmBase;
  endfunction

  function int unsigned tcm_bytes(int tcm);
    return (tcm == 0) ? cfg.ItcmBytes : cfg.DtcmBytes;
  endfunction

  // Writes one 32-bit word (addr word-aligned) into its TCM with check bits.
  function void write_word(bit [31:0] addr, bit [31:0] data);
    int t = tcm_of(addr);
    if (t < 0) $fatal(1, "ib_tcm_loader: %h is not in a TCM", addr);
    bd.write39(t, addr - tcm_base(t), ecc.encode(data));
    if (to_model) begin
      for (int i = 0; i < 4; i++) ib_ref_mem_write8_at(ref_inst, addr + i, data[8*i+:8]);
    end
  endfunction

  // Writes a raw 39-bit code word (error injection); the model is not touched.
  function void write_raw(bit [31:0] addr, bit [38:0] code);
    int t = tcm_of(addr);
    if (t < 0) $fatal(1, "ib_tcm_loader: %h is not in a TCM", addr);
    bd.write39(t, addr - tcm_base(t), code);
  endfunction

  function bit [38:0] read_raw(bit [31:0] addr);
    int t = tcm_of(addr);
    if (t < 0) $fatal(1, "ib_tcm_loader: %h is not in a TCM", addr);
    return bd.read39(t, addr - tcm_base(t));
  endfunction

  // Reads and decodes one word; status 0 clean, 1 corrected, 2 uncorrectable.
  function bit [31:0] read_word(bit [31:0] addr, output int unsigned status);
    return ecc.decode(read_raw(addr), status);
  endfunction

  function void clear(int tcm);
    bit [31:0] base = tcm_base(tcm);
    for (int unsigned off = 0; off < tcm_bytes(tcm); off += 4) begin
      bd.write39(tcm, off, ecc.encode(32'h0));
    end
    if (to_model) begin
      for (int unsigned off = 0; off < tcm_bytes(tcm); off++) begin
        ib_ref_mem_write8_at(ref_inst, base + off, 8'h00);
      end
    end
  endfunction

  // Loads an image: TCM words by backdoor (bytes of a touched word that the image does not hold
  // are zero), other addresses into the AXI memory model; every byte into the model.
  function void load(ib_mem_image img);
    bit [31:0] words[bit [31:0]];
    foreach (img.bytes[a]) begin
      bit [31:0] wa = a & ~32'h3;
      if (tcm_of(a) >= 0) begin
        if (!words.exists(wa)) words[wa] = '0;
        words[wa][8*(a-wa)+:8] = img.bytes[a];
      end else begin
        axi_mem.write8(a, img.bytes[a]);
        if (to_model) ib_ref_mem_write8_at(ref_inst, a, img.bytes[a]);
      end
    end
    foreach (words[wa]) write_word(wa, words[wa]);
  endfunction

endclass : ib_tcm_loader
