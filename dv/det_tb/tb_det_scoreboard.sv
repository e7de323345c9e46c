// Output scoreboard: every beat against the model's pages, in order, phase by phase
module tb_det_scoreboard (
    input logic        clk,
    input logic        rst_n,
    input logic [63:0] tdata,
    input logic        tvalid,
    input logic        tready,
    input logic        tlast,
    input logic        tuser
);
  import tb_pkg::*;
  import tb_det_pkg::*;

  logic [65:0] expected[$];
  int unsigned beat_page[$];
  int unsigned beat_index[$];
  int phase_first[int];
  int unsigned next_beat = 0;
  int unsigned my_phase = 0;
  int unsigned beats_checked = 0;
  int unsigned pages_done = 0;

  // Cycles of each page's first and last output beat, for the throughput figures
  int unsigned first_out_cycle[int];
  int unsigned last_out_cycle[int];

  // Expected file: "p N" phase start, "page N" page start, "o U L DATA" a beat
  task automatic load(input string dir);
    int fd;
    string op;
    int unsigned value;
    int unsigned user;
    int unsigned last;
    int unsigned page = 0;
    int unsigned index = 0;
    logic [63:0] data;
    int code;

    fd = $fopen({dir, "/out.txt"}, "r");
    if (fd == 0) begin
      fail({"cannot open ", dir, "/out.txt"});
      return;
    end
    while (!$feof(
        fd
    )) begin
      code = $fscanf(fd, "%s", op);
      if (code != 1) break;
      if (op == "o") begin
        code = $fscanf(fd, "%d %d %h\n", user, last, data);
        if (code != 3) begin
          fail("out.txt: bad beat line");
          break;
        end
        expected.push_back({user[0], last[0], data});
        beat_page.push_back(page);
        beat_index.push_back(index);
        index++;
      end else begin
        code = $fscanf(fd, "%d\n", value);
        if (code != 1) begin
          fail({"out.txt: bad line ", op});
          break;
        end
        if (op == "p") phase_first[value] = expected.size();
        else if (op == "page") begin
          page  = value;
          index = 0;
        end else begin
          fail({"out.txt: unknown line ", op});
          break;
        end
      end
    end
    $fclose(fd);
  endtask

  // Last expected beat of a phase, plus one
  function automatic int unsigned phase_end(int unsigned ph);
    for (int p = ph + 1; p < ph + 64; p++) if (phase_first.exists(p)) return phase_first[p];
    return expected.size();
  endfunction

  always @(posedge clk) begin
    if (tb_det_pkg::phase != my_phase) begin
      // A reset cuts the page in flight, and the next phase starts afresh.
      my_phase  = tb_det_pkg::phase;
      next_beat = phase_first.exists(my_phase) ? phase_first[my_phase] : expected.size();
    end
    if (rst_n && tvalid && tready) begin
      tb_det_pkg::out_beats++;
      if (next_beat >= phase_end(my_phase)) begin
        fail($sformatf(
             "output beat %h (tuser %b, tlast %b) past the last expected beat", tdata, tuser, tlast
             ));
      end else begin
        if ({tuser, tlast, tdata} !== expected[next_beat])
          fail($sformatf(
               "page %0d beat %0d: seen tuser %b tlast %b %h, expected tuser %b tlast %b %h",
               beat_page[next_beat],
               beat_index[next_beat],
               tuser,
               tlast,
               tdata,
               expected[next_beat][65],
               expected[next_beat][64],
               expected[next_beat][63:0]
               ));
        if (beat_index[next_beat] == 0) first_out_cycle[beat_page[next_beat]] = tb_pkg::cycle;
        if (expected[next_beat][64]) begin
          last_out_cycle[beat_page[next_beat]] = tb_pkg::cycle;
          pages_done++;
        end
        next_beat++;
        beats_checked++;
      end
    end
  end

  // The last phase must leave in full.
  function automatic bit complete();
    return next_beat == phase_end(my_phase);
  endfunction

  function automatic int unsigned missing();
    return phase_end(my_phase) - next_beat;
  endfunction

endmodule
