// Extrinsic write monitor: every engine write-back against the model's dump
module tb_w_monitor #(
    parameter int ENGINES = 4
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  start,
    input logic [   ENGINES-1:0] wr_valid,
    input logic [ ENGINES*6-1:0] wr_word,
    input logic [ ENGINES*6-1:0] wr_sym,
    input logic [ENGINES*36-1:0] wr_ext,
    input logic [ ENGINES*6-1:0] wr_dec,
    input logic                  wr_cols,
    input logic                  disp_valid,
    input logic                  disp_first,
    input logic                  xs_start,
    input logic                  decoding
);
  import tb_pkg::*;

  localparam int Stride = 64;
  localparam int HalfSize = Stride * Stride;
  localparam int HiMax = 16;

  typedef struct {
    int unsigned phase;
    int unsigned job;
    int unsigned n;
    int unsigned hi_used;
    int unsigned skip;
  } decode_t;

  decode_t            decodes                                                  [             $];
  logic        [41:0] expected                                                 [HiMax*HalfSize];
  bit                 written                                                  [      HalfSize];
  string              dir;
  bit                 loaded = 1'b0;

  int unsigned        phase = 0;
  logic               rst_seen_high = 1'b0;
  int unsigned        index = 0;  // next entry of decodes
  bit                 active = 1'b0;  // a decode is being followed
  bit                 pending = 1'b0;  // xs_start seen, first dispatch not yet
  decode_t            current;
  int unsigned        half = 0;
  int unsigned        writes = 0;
  int unsigned        mismatches = 0;
  int unsigned        decodes_checked = 0;
  int unsigned        writes_checked = 0;

  initial begin
    int fd;
    decode_t entry;

    wait (start);
    if (!$value$plusargs("case=%s", dir)) dir = ".";
    fd = $fopen({dir, "/wmon.txt"}, "r");
    if (fd == 0) fail({"cannot open ", dir, "/wmon.txt"});
    else begin
      while ($fscanf(
          fd, "%d %d %d %d %d\n", entry.phase, entry.job, entry.n, entry.hi_used, entry.skip
      ) == 5)
      decodes.push_back(entry);
      $fclose(fd);
    end
    loaded = 1'b1;
  end

  // Half-iteration and frame bookkeeping
  // A job aborted while decoding stops early, so only its values are checked.
  function automatic bit cut_short();
    return tb_pkg::aborted_as(current.job) == AbortDecode;
  endfunction

  // An abort in the cycle a decode starts can stop it before any dispatch,
  // so an aborted decode that has already ended has nothing left to follow.
  function automatic bit never_decodes(int unsigned job);
    int state;
    state = tb_pkg::aborted_as(job);
    return state != AbortNone && (state != AbortDecode || tb_pkg::end_cycle.exists(job));
  endfunction

  task automatic close_half();
    if (active && half > 0 && !current.skip && !cut_short() && writes != current.n * current.n)
      fail($sformatf(
           "W monitor: job %0d half-iteration %0d wrote %0d symbols, expected %0d",
           current.job,
           half,
           writes,
           current.n * current.n
           ));
  endtask

  task automatic close_decode();
    close_half();
    if (active && !current.skip) begin
      if (cut_short() ? half > current.hi_used : half != current.hi_used)
        fail($sformatf("W monitor: job %0d ran %0d half-iterations, model %0d", current.job, half, current.hi_used));
      decodes_checked++;
    end
    active = 1'b0;
  endtask

  task automatic open_decode();
    close_decode();
    while (index < decodes.size() && decodes[index].phase == phase && never_decodes(decodes[index].job)) index++;
    if (index >= decodes.size() || decodes[index].phase != phase) begin
      fail("W monitor: a decode started that the case does not expect");
      return;
    end
    current = decodes[index];
    index++;
    active = 1'b1;
    half   = 0;
    if (!current.skip) $readmemh($sformatf("%s/w_%0d.hex", dir, current.job), expected);
  endtask

  task automatic open_half();
    if (!active) return;
    half++;
    writes = 0;
    mismatches = 0;
    foreach (written[a]) written[a] = 1'b0;
    if (half > HiMax) fail($sformatf("W monitor: job %0d went past %0d half-iterations", current.job, HiMax));
  endtask

  task automatic check_write(input int e);
    int unsigned word;
    int unsigned sym;
    int unsigned row;
    int unsigned col;
    logic [41:0] seen;
    logic [41:0] want;

    word = wr_word[e*6+:6];
    sym  = wr_sym[e*6+:6];
    if (!active) begin
      fail($sformatf("W monitor: engine %0d wrote word %0d symbol %0d outside a decode", e, word, sym));
      return;
    end
    if (current.skip) return;
    if (half == 0 || half > HiMax) return;
    if (word >= current.n || sym >= current.n) begin
      fail($sformatf(
           "W monitor: job %0d half-iteration %0d: engine %0d wrote word %0d symbol %0d past n = %0d",
           current.job,
           half,
           e,
           word,
           sym,
           current.n
           ));
      return;
    end
    if (wr_cols !== (half % 2 == 0))
      fail($sformatf("W monitor: job %0d half-iteration %0d written with wr_cols = %b", current.job, half, wr_cols));
    row = wr_cols ? sym : word;
    col = wr_cols ? word : sym;
    if (written[row*Stride+col])
      fail($sformatf(
           "W monitor: job %0d half-iteration %0d: element (%0d, %0d) written twice", current.job, half, row, col));
    written[row*Stride+col] = 1'b1;
    writes++;
    writes_checked++;
    seen = {wr_dec[e*6+:6], wr_ext[e*36+:36]};
    want = expected[(half-1)*HalfSize+row*Stride+col];
    if (seen !== want) begin
      if (mismatches < 4)
        fail($sformatf(
             "W monitor: job %0d half-iteration %0d element (%0d, %0d): expected dec %h W %h, seen dec %h W %h",
             current.job,
             half,
             row,
             col,
             want[41:36],
             want[35:0],
             seen[41:36],
             seen[35:0]
             ));
      mismatches++;
    end
  endtask

  logic decoding_last = 1'b0;

  always @(posedge clk) begin
    decoding_last <= decoding;
    if (!rst_n) begin
      if (rst_seen_high) begin
        phase++;
        active  = 1'b0;
        pending = 1'b0;
        while (index < decodes.size() && decodes[index].phase < phase) index++;
      end
      rst_seen_high <= 1'b0;
    end else if (loaded) begin
      rst_seen_high <= 1'b1;
      if (xs_start) begin
        close_half();
        pending = 1'b1;
      end
      if (disp_valid && pending) begin
        pending = 1'b0;
        if (disp_first) open_decode();
        open_half();
      end
      for (int e = 0; e < ENGINES; e++) if (wr_valid[e]) check_write(e);
      // Writes belong to the decode, so none may land after DECODING falls.
      if (decoding_last && !decoding) close_decode();
    end
  end

  // Called once the case has drained
  task automatic finish();
    close_decode();
    while (index < decodes.size() && (decodes[index].phase < phase || never_decodes(decodes[index].job))) index++;
    if (index < decodes.size())
      fail($sformatf(
           "W monitor: %0d expected decodes never started (next job %0d)", decodes.size() - index, decodes[index].job));
  endtask

endmodule
