// ib_test_axi_load: a program (+PROG=<name>) written into the ITCM and DTCM through the AXI
// slave port by the DMA master (random backpressure), with the core held by fetch disabled; the
// DTCM is zeroed the same way first. Then fetch is enabled and the program runs to its end under
// the scoreboard (the model's memory holds what the bursts wrote).
class ib_test_axi_load extends ib_test_base;

  string prog;

  function new(ib_tb_vifs vifs);
    super.new("axi_load", vifs);
    if (!$value$plusargs("PROG=%s", prog)) prog = "";
    max_cycles = 2_000_000;
  endfunction

  task body();
    ib_mem_image        img = new();
    bit          [63:0] beats                      [$];
    int unsigned        bus = vifs.axi_s.bus_bytes;
    bit          [31:0] blk                        [bit [31:0]];
    bit                 ok;
    int                 code;
    if (prog == "" || sw_dir == "" || !img.load_vmem(
            {sw_dir, "/", prog, ".vmem"}
        ) || !img.load_syms(
            {sw_dir, "/", prog, ".sym"}
        )) begin
      fail($sformatf("cannot read program '%s' in '%s'", prog, sw_dir));
      return;
    end
    reset_dut();
    // Zero the DTCM through the slave port, 64 beats per burst.
    for (
        bit [31:0] a = env.cfg.DtcmBase; a < env.cfg.DtcmBase + env.cfg.DtcmBytes; a += 64 * bus
    ) begin
      beats.delete();
      repeat (64) beats.push_back('0);
      env.dma.drv.queue_write(env.dma.seq.write_words(a, beats, 4'h1));
    end
    // Zeroing completes before the image is written (bursts of different IDs may reorder).
    env.dma.drv.wait_idle(500_000, ok);
    check(ok, "DTCM zeroing through the slave port did not complete");
    if (!ok) return;
    // The image, in 16-beat bursts of the blocks it touches.
    foreach (img.bytes[a]) blk[a&~32'(16*bus-1)] = 1;
    foreach (blk[a]) begin
      beats.delete();
      for (int unsigned i = 0; i < 16; i++) begin
        bit [63:0] d = '0;
        for (int unsigned b = 0; b < bus; b++) begin
          bit [31:0] ba = a + i * bus + b;
          if (img.bytes.exists(ba)) d[8*b+:8] = img.bytes[ba];
        end
        beats.push_back(d);
      end
      env.dma.drv.queue_write(env.dma.seq.write_words(a, beats, 4'h2));
    end
    env.dma.drv.wait_idle(500_000, ok);
    check(ok, "program load through the slave port did not complete");
    if (!ok || env.failure() != "") return;
    note($sformatf(
         "loaded %0d bytes in %0d bursts through the slave port",
         img.bytes.size(),
         env.dma.drv.n_done
         ));
    use_image(img);
    // The model starts from the boot address with the memory the bursts wrote.
    reset_dut();
    run_program(max_cycles - cycle() - 1000, code);
    if (code > 0) fail($sformatf("exit code %0d", code));
  endtask

endclass : ib_test_axi_load
