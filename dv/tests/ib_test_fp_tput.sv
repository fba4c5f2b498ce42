// ib_test_fp_tput: FMA throughput (architecture, floating-point targets) from the program
// fp_tput (+PROG, default fp_tput): each kernel timed with mcycle at two lengths, the slope
// taken so that the measurement's fixed cost cancels. Checks: an independent FMADD stream
// beside integer work at most 1 cycle per FMADD; a dependent chain at most 5 cycles per FMADD
// (one per FMA latency); the four-way unrolled dot product from DTCM at least 0.5 FMADD per
// cycle. Prints the three figures. Under the reference-model scoreboard; ftl only.
class ib_test_fp_tput extends ib_test_base;

  // Lengths of the kernels in fp_tput.S
  localparam int unsigned StreamN1 = 64;
  localparam int unsigned StreamN2 = 192;
  localparam int unsigned ChainN1 = 32;
  localparam int unsigned ChainN2 = 96;
  localparam int unsigned DotIt1 = 16;
  localparam int unsigned DotIt2 = 48;
  localparam int unsigned DotFmaPerIt = 4;
  // Targets
  localparam real StreamMaxCpf = 1.0;  // cycles per FMADD
  localparam real ChainMaxCpf = 5.0;
  localparam real DotMinFpc = 0.5;  // FMADD per cycle

  string prog;

  function new(ib_tb_vifs vifs);
    super.new("fp_tput", vifs);
    if (!$value$plusargs("PROG=%s", prog)) prog = "fp_tput";
    max_cycles = 200_000;
  endfunction

  task body();
    int code;
    real stream, chain, dot;
    bit [31:0] r[6];
    if (!env.fp_iface || !env.cfg.HasFpu) begin
      fail("the DUT has no FP unit with its retirement interface (ftl with HasFpu only)");
      return;
    end
    reset_dut();
    void'(load_program(prog));
    if (errors.size() != 0) return;
    run_program(max_cycles - 1000, code);
    if (code != 0) begin
      fail($sformatf("exit code %0d", code));
      return;
    end
    foreach (r[i]) r[i] = result(i);
    if (errors.size() != 0) return;
    if (r[1] <= r[0] || r[3] <= r[2] || r[5] <= r[4]) begin
      fail($sformatf("cycle counts do not grow with the length: %p", r));
      return;
    end
    stream = real'(r[1] - r[0]) / real'(StreamN2 - StreamN1);
    chain  = real'(r[3] - r[2]) / real'(ChainN2 - ChainN1);
    dot    = real'(DotFmaPerIt * (DotIt2 - DotIt1)) / real'(r[5] - r[4]);
    note($sformatf(
         "independent FMADD stream: %0.3f cycles per FMADD (%0d cycles for %0d, %0d for %0d)",
         stream,
         r[0],
         StreamN1,
         r[1],
         StreamN2
         ));
    note($sformatf(
         "dependent FMADD chain: %0.3f cycles per FMADD (%0d for %0d, %0d for %0d)",
         chain,
         r[2],
         ChainN1,
         r[3],
         ChainN2
         ));
    note($sformatf(
         "dot product from DTCM, unrolled four ways: %0.3f FMADD per cycle (%0d cycles for %0d iterations, %0d for %0d)",
         dot,
         r[4],
         DotIt1,
         r[5],
         DotIt2
         ));
    check(stream <= StreamMaxCpf, $sformatf(
          "independent stream %0.3f cycles per FMADD > %0.1f", stream, StreamMaxCpf));
    check(chain <= ChainMaxCpf, $sformatf(
          "dependent chain %0.3f cycles per FMADD > %0.1f", chain, ChainMaxCpf));
    check(dot >= DotMinFpc, $sformatf("dot product %0.3f FMADD per cycle < %0.1f", dot, DotMinFpc));
  endtask

endclass : ib_test_fp_tput
