// Output beats and status words against the reference model
module tb_scoreboard (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               start,
    input  logic        [63:0] m_tdata,
    input  logic               m_tvalid,
    input  logic               m_tready,
    input  logic               m_tlast,
    input  logic               m_tuser,
    input  int unsigned        status_seq,
    input  logic        [31:0] status_word,
    output int unsigned        frames_out,
    output int unsigned        statuses_read,
    output logic               out_done,
    output logic               status_done,
    output logic               status_next
);
  import tb_pkg::*;

  typedef struct {
    int unsigned phase;
    int unsigned job;
    int unsigned beat;
    logic [65:0] value;
  } beat_t;

  typedef struct {
    int unsigned phase;
    int unsigned job;
    logic [31:0] value;
    logic [31:0] mask;
    int          hi_max;
    logic [95:0] failed_by_half;
  } status_t;

  localparam logic [31:0] StatusTag = 32'h0000_00FF;
  localparam logic [31:0] StatusConverged = 32'h0000_2000;
  localparam logic [31:0] StatusAborted = 32'h0000_4000;
  localparam logic [31:0] StatusLenErr = 32'h0000_8000;
  localparam logic [31:0] StatusValid = 32'h8000_0000;

  beat_t out_expected[$];
  status_t status_expected[$];
  int unsigned out_index = 0;
  int unsigned status_index = 0;
  int unsigned phase = 0;
  int unsigned frame_errors = 0;
  int unsigned status_seen = 0;
  int unsigned beats_checked = 0;
  logic rst_seen_high = 1'b0;
  bit loaded;

  initial begin
    frames_out = 0;
    statuses_read = 0;
  end

  task automatic load(input string dir);
    int fd;
    int code;
    beat_t beat;
    status_t status;
    int unsigned user;
    int unsigned last;
    logic [63:0] data;

    fd = $fopen({dir, "/out_exp.txt"}, "r");
    if (fd == 0) fail({"cannot open ", dir, "/out_exp.txt"});
    else begin
      while ($fscanf(
          fd, "%d %d %d %d %d %h\n", beat.phase, beat.job, beat.beat, user, last, data
      ) == 6) begin
        beat.value = {user[0], last[0], data};
        out_expected.push_back(beat);
      end
      $fclose(fd);
    end

    fd = $fopen({dir, "/status_exp.txt"}, "r");
    if (fd == 0) fail({"cannot open ", dir, "/status_exp.txt"});
    else begin
      while ($fscanf(
          fd,
          "%d %d %h %h %d %h\n",
          status.phase,
          status.job,
          status.value,
          status.mask,
          status.hi_max,
          status.failed_by_half
      ) == 6)
      status_expected.push_back(status);
      $fclose(fd);
    end
  endtask

  initial begin
    string dir;

    loaded = 1'b0;
    wait (start);
    if (!$value$plusargs("case=%s", dir)) dir = ".";
    load(dir);
    note($sformatf(
         "scoreboard expects %0d output beats and %0d status words", out_expected.size(), status_expected.size()));
    loaded = 1'b1;
  end

  // A reset drops whatever the old phase still owed.
  always @(posedge clk) begin
    if (rst_n) rst_seen_high <= 1'b1;
    else if (rst_seen_high) begin
      rst_seen_high <= 1'b0;
      phase = phase + 1;
      while (out_index < out_expected.size() && out_expected[out_index].phase < phase) out_index++;
      while (status_index < status_expected.size() && status_expected[status_index].phase < phase) status_index++;
      frame_errors = 0;
      note($sformatf("reset: scoreboard moves on to phase %0d", phase));
    end

    // An aborted job sends nothing, so its expected beats are passed over.
    while (out_index < out_expected.size() && tb_pkg::aborted_as(out_expected[out_index].job) != AbortNone) out_index++;
    if (rst_n && loaded && m_tvalid && m_tready) check_beat();
    if (status_seq != status_seen && loaded) begin
      status_seen = status_seq;
      check_status();
    end
  end

  // Output stream
  task automatic check_beat();
    beat_t exp_beat;

    if (out_index >= out_expected.size()) begin
      fail($sformatf("unexpected output beat %h after the last expected frame", {m_tuser, m_tlast, m_tdata}));
      return;
    end
    exp_beat = out_expected[out_index];
    beats_checked++;
    if ({m_tuser, m_tlast, m_tdata} !== exp_beat.value) begin
      if (frame_errors < 4)
        fail($sformatf(
             "output job %0d beat %0d: expected user %0d last %0d data %h, seen user %0d last %0d data %h",
             exp_beat.job,
             exp_beat.beat,
             exp_beat.value[65],
             exp_beat.value[64],
             exp_beat.value[63:0],
             m_tuser,
             m_tlast,
             m_tdata
             ));
      frame_errors++;
    end

    // A status beat ends a frame, expected or not, so a short frame
    // does not shift every later comparison.
    if (m_tlast && !exp_beat.value[64]) begin
      fail($sformatf("output job %0d ended after %0d beats, early", exp_beat.job, exp_beat.beat + 1));
      while (out_index < out_expected.size() && !out_expected[out_index].value[64]) out_index++;
    end
    if (m_tlast || exp_beat.value[64]) frame_errors = 0;
    if (m_tlast) frames_out <= frames_out + 1;
    out_index++;
  endtask

  // Status words read by the host
  task automatic check_status();
    status_t exp_status;
    int unsigned hi_seen;
    logic [5:0] failed_exp;

    if (status_index >= status_expected.size()) begin
      fail($sformatf("unexpected status word %h", status_word));
      return;
    end
    exp_status = status_expected[status_index];
    case (tb_pkg::aborted_as(exp_status.job))
      AbortNone: ;
      // HI_USED depends on when the abort met the dispatch, so only its bound is known here.
      // FAILED must then be the model's count for the half-iteration that HI_USED names.
      AbortDecode: begin
        hi_seen = status_word[12:8];
        failed_exp = (hi_seen == 0 || hi_seen > 16) ? 6'd0 : exp_status.failed_by_half[6*(hi_seen-1)+:6];
        exp_status.value = (exp_status.value & (StatusTag | StatusLenErr)) | StatusAborted | StatusValid
            | {10'd0, failed_exp, 16'd0};
        exp_status.mask = StatusTag | StatusLenErr | StatusAborted | StatusValid | StatusConverged
            | 32'h003F_0000;
        exp_status.hi_max = status_expected[status_index].value[12:8];
      end
      default: begin
        exp_status.value = (exp_status.value & (StatusTag | StatusLenErr)) | StatusAborted | StatusValid;
        exp_status.mask = '1;
        exp_status.hi_max = -1;
      end
    endcase
    if ((status_word & exp_status.mask) !== (exp_status.value & exp_status.mask))
      fail($sformatf(
           "status of job %0d: expected %h (mask %h), seen %h",
           exp_status.job,
           exp_status.value,
           exp_status.mask,
           status_word
           ));
    else if (exp_status.hi_max >= 0 && status_word[12:8] > exp_status.hi_max)
      fail($sformatf("status of job %0d: HI_USED %0d above %0d", exp_status.job, status_word[12:8], exp_status.hi_max));
    status_index++;
    statuses_read <= statuses_read + 1;
  endtask

  // The next expected beat is a status beat, settled between clock edges for the
  // monitors that sample it at the next edge
  initial status_next = 1'b0;

  always @(negedge clk)
    status_next <= loaded && out_index < out_expected.size() && out_expected[out_index].phase == phase
        && out_expected[out_index].value[64];

  assign out_done = loaded && out_index >= out_expected.size();
  assign status_done = loaded && status_index >= status_expected.size();

endmodule
