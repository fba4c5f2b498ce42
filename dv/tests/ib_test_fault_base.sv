// ib_test_fault_base: frame of the fault-collector tests. reset_fault() starts the
// fault-collector model (ib_fault_model), which checks every page access, the collector's
// outputs and the retire watchdog's events from the reset on, and the NMI watcher (the cycle of
// every NMI trap entry on the retirement port), then resets the design. load_fault_program()
// loads a program whose NMI handler is nmi_entry and places a jump to it at the NMI vector (the
// same word in the reference model's memory). At the end, check_model() requires the model to
// have compared at least one page read.
virtual class ib_test_fault_base extends ib_test_base;

  longint unsigned nmi_cycles[$];  // NMI trap entries (RET_INTR with nmi)

  function new(string name, ib_tb_vifs vifs);
    super.new(name, vifs);
  endfunction

  // JAL x0 from pc to target.
  static function bit [31:0] jal_x0(bit [31:0] pc, bit [31:0] target);
    bit [31:0] off = target - pc;
    return {off[20], off[10:1], off[11], off[19:12], 5'd0, 7'h6f};
  endfunction

  function ib_mem_image load_fault_program(string prog);
    ib_mem_image img = new();
    if (sw_dir == "") begin
      fail("no +SW_DIR given");
      return img;
    end
    if (!img.load_vmem(
            {sw_dir, "/", prog, ".vmem"}
        ) || !img.load_syms(
            {sw_dir, "/", prog, ".sym"}
        )) begin
      fail($sformatf("cannot read %s/%s.vmem or .sym", sw_dir, prog));
      return img;
    end
    if (!img.has_sym("nmi_entry")) begin
      fail($sformatf("%s has no nmi_entry", prog));
      return img;
    end
    img.write32(env.cfg.NmiVector, jal_x0(env.cfg.NmiVector, img.sym("nmi_entry")));
    patch_image(img);
    load_image(img);
    return img;
  endfunction

  // Test data written into the image before it is loaded.
  virtual function void patch_image(ib_mem_image img);
  endfunction

  task reset_fault();
    fork
      env.fault_model.run();
      watch_nmi();
    join_none
    reset_dut();
  endtask

  task watch_nmi();
    forever begin
      @(posedge vifs.probe.clk);
      if (vifs.probe.rst_n === 1'b1 && vifs.probe.retire[0].kind == ib_pkg::RET_INTR &&
          vifs.probe.retire[0].nmi) begin
        nmi_cycles.push_back(vifs.probe.cycle);
      end
    end
  endtask

  function void check_model();
    check(env.fault_model.n_reads > 0, "the fault model compared no page read");
    note($sformatf(
         "fault model: %0d page reads compared, %0d events, %0d records queued",
         env.fault_model.n_reads,
         env.fault_model.n_events,
         env.fault_model.n_logged
         ));
  endfunction

endclass : ib_test_fault_base
