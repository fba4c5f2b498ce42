// ib_axi_peer_ref: the other master on AXI memory (ib_axi_mem_peer) with its writes passed to the
// reference model as they happen (ib_ref_dma_write8: the model's memory, and a window in which a
// read of the DUT may still return a byte's old value). A write into AXI memory does not clear
// the model's reservation (the hart learns of it only from the slave's exclusive monitor).
class ib_axi_peer_ref extends ib_axi_mem_pkg::ib_axi_mem_peer;

  int unsigned ref_inst = 0;  // reference-model instance (ib_env_pkg::ib_ref_enter)

  function new(ib_axi_mem_pkg::ib_axi_mem mem);
    super.new(mem);
  endfunction

  virtual function void wrote(bit [31:0] addr, bit [7:0] data);
    ib_ref_dma_write8_at(ref_inst, addr, data);
  endfunction

endclass : ib_axi_peer_ref
