// Aborts of a gate-level case, marked from the case's own expectations
// The netlist has no job tracker to tell which job an abort marked, so each expected abort marks its
// job from the start of the run. The scoreboard then checks that job's status and missing output at
// the ports, and a netlist that aborted another job fails there.
module tb_gate_aborts;

  localparam int TargetNone = -1;
  localparam int StateAny = 9;

  initial begin
    string dir;
    int fd;
    int phase;
    int target;
    int state;

    if (!$value$plusargs("case=%s", dir)) tb_pkg::fail("no +case folder for the expected aborts");
    else begin
      fd = $fopen({dir, "/aborts.txt"}, "r");
      if (fd == 0) tb_pkg::fail({"cannot open ", dir, "/aborts.txt"});
      else begin
        while ($fscanf(fd, "%d %d %d\n", phase, target, state) == 3) begin
          if (target == TargetNone) continue;
          if (target < 0 || state == StateAny || state == tb_pkg::AbortNone)
            tb_pkg::fail("a gate-level case must name the job and state of every abort");
          else begin
            tb_pkg::abort_state[target] = state;
            tb_pkg::note($sformatf("job %0d is expected to be aborted in state %0d", target, state));
          end
        end
        $fclose(fd);
      end
    end
  end

endmodule

bind tb_top tb_gate_aborts u_gate_aborts ();
