`include "tsr_defs.vh"

// Unit testbench of the register file, job queue and status queue
module tb_host_unit;

  // Clock and reset
  reg clk;
  reg rst_n = 1'b0;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // APB
  reg  [           11:0] paddr = 12'd0;
  reg                    psel = 1'b0;
  reg                    penable = 1'b0;
  reg                    pwrite = 1'b0;
  reg  [           31:0] pwdata = 32'd0;
  reg  [            3:0] pstrb = 4'd0;
  reg  [            2:0] pprot = 3'd0;
  wire                   pready;
  wire [           31:0] prdata;
  wire                   pslverr;

  // Scheduler and input side of the job queue
  reg                    load_done = 1'b0;
  reg                    load_len_err = 1'b0;
  reg                    load_dropped = 1'b0;
  reg                    load_half = 1'b0;
  reg                    pop = 1'b0;
  reg                    mark_oldest = 1'b0;

  // Output side of the status queue and other inputs
  reg                    stat_push = 1'b0;
  reg  [           31:0] stat_push_data = 32'd0;
  reg                    decoding = 1'b0;
  reg                    len_err_event = 1'b0;

  // Between the units
  wire                   job_push;
  wire [ `TSR_TAG_W-1:0] job_push_tag;
  wire [`TSR_MODE_W-1:0] job_push_mode;
  wire                   job_full;
  wire [            2:0] job_count;
  wire                   abort_req;
  wire                   stat_pop;
  wire                   stat_empty;
  wire [           31:0] stat_head;
  wire [            3:0] stat_level;
  wire                   stat_full;
  wire                   irq;

  wire                   load_valid;
  wire [            5:0] load_n;
  wire                   load_marked;
  wire                   head_valid;
  wire                   head_loaded;
  wire                   head_marked;
  wire                   head_len_err;
  wire                   head_dropped;
  wire                   head_half;
  wire [ `TSR_TAG_W-1:0] head_tag;
  wire [`TSR_MODE_W-1:0] head_mode;
  wire                   any_unmarked;

  tsr_apb_regs u_apb_regs (
      .clk(clk),
      .rst_n(rst_n),
      .s_apb_paddr(paddr),
      .s_apb_psel(psel),
      .s_apb_penable(penable),
      .s_apb_pwrite(pwrite),
      .s_apb_pwdata(pwdata),
      .s_apb_pstrb(pstrb),
      .s_apb_pprot(pprot),
      .s_apb_pready(pready),
      .s_apb_prdata(prdata),
      .s_apb_pslverr(pslverr),
      .job_push(job_push),
      .job_push_tag(job_push_tag),
      .job_push_mode(job_push_mode),
      .job_full(job_full),
      .job_count(job_count),
      .abort_req(abort_req),
      .stat_pop(stat_pop),
      .stat_empty(stat_empty),
      .stat_head(stat_head),
      .stat_level(stat_level),
      .decoding(decoding),
      .len_err_event(len_err_event),
      .irq(irq)
  );

  tsr_job_queue u_job_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push(job_push),
      .push_tag(job_push_tag),
      .push_mode(job_push_mode),
      .full(job_full),
      .count(job_count),
      .load_valid(load_valid),
      .load_n(load_n),
      .load_marked(load_marked),
      .load_done(load_done),
      .load_len_err(load_len_err),
      .load_dropped(load_dropped),
      .load_half(load_half),
      .head_valid(head_valid),
      .head_loaded(head_loaded),
      .head_marked(head_marked),
      .head_len_err(head_len_err),
      .head_dropped(head_dropped),
      .head_half(head_half),
      .head_tag(head_tag),
      .head_mode(head_mode),
      .pop(pop),
      .mark_oldest(mark_oldest),
      .any_unmarked(any_unmarked)
  );

  tsr_status_fifo u_status_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(stat_push),
      .push_data(stat_push_data),
      .full(stat_full),
      .pop(stat_pop),
      .empty(stat_empty),
      .head(stat_head),
      .level(stat_level)
  );

  // Register offsets
  localparam [11:0] ID = `TSR_REG_ID;
  localparam [11:0] MODE = `TSR_REG_MODE;
  localparam [11:0] BYPASS = `TSR_REG_BYPASS;
  localparam [11:0] VERSION = `TSR_REG_VERSION;
  localparam [11:0] ALPHA0 = `TSR_REG_ALPHA0;
  localparam [11:0] ALPHA1 = `TSR_REG_ALPHA1;
  localparam [11:0] BETA0 = `TSR_REG_BETA0;
  localparam [11:0] BETA1 = `TSR_REG_BETA1;
  localparam [11:0] BETA2 = `TSR_REG_BETA2;
  localparam [11:0] BETA3 = `TSR_REG_BETA3;
  localparam [11:0] SUBMIT = `TSR_REG_SUBMIT;
  localparam [11:0] ABORT = `TSR_REG_ABORT;
  localparam [11:0] STATUS = `TSR_REG_STATUS;
  localparam [11:0] LEVEL = `TSR_REG_LEVEL;
  localparam [11:0] IRQ_ST = `TSR_REG_IRQ_STATUS;
  localparam [11:0] IRQ_EN = `TSR_REG_IRQ_ENABLE;

  localparam [31:0] MODE_RESET = 32'h0108_473F;
  localparam [31:0] RELEASE_1_0 = 32'h0000_0100;
  localparam [31:0] VALID = 32'h8000_0000;

  // Results
  integer passed = 0;
  integer failed = 0;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed = passed + 1;
    end else begin
      failed = failed + 1;
      $error("%0t: %s", $time, what);
    end
  endtask

  // Abort pulses, counted at every edge
  integer abort_pulses;

  always @(posedge clk) begin
    if (!rst_n) abort_pulses <= 0;
    else if (abort_req) abort_pulses <= abort_pulses + 1;
  end

  // APB phases. Inputs change on the falling edge; outputs are sampled one
  // time unit later, inside the access cycle.
  task automatic apb_setup(input bit write, input [11:0] addr, input [31:0] data, input [3:0] strb);
    @(negedge clk);
    paddr   = addr;
    pwrite  = write;
    pwdata  = data;
    pstrb   = write ? strb : 4'd0;
    psel    = 1'b1;
    penable = 1'b0;
  endtask

  task automatic apb_access();
    @(negedge clk);
    penable = 1'b1;
    #1;
  endtask

  task automatic apb_finish();
    @(posedge clk);
    #1;
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
  endtask

  task automatic apb_write(input [11:0] addr, input [31:0] data, input [3:0] strb,
                           input bit expect_error, input string what);
    apb_setup(1'b1, addr, data, strb);
    apb_access();
    check(pready === 1'b1, {what, ": pready low"});
    check(pslverr === expect_error, $sformatf(
          "%s: pslverr %b, expected %b", what, pslverr, expect_error));
    apb_finish();
  endtask

  task automatic apb_read(input [11:0] addr, output [31:0] data, output bit error);
    apb_setup(1'b0, addr, 32'd0, 4'd0);
    apb_access();
    data  = prdata;
    error = pslverr;
    apb_finish();
  endtask

  task automatic expect_read(input [11:0] addr, input [31:0] expected, input string what);
    reg [31:0] data;
    bit error;
    apb_read(addr, data, error);
    check(!error, {what, ": pslverr on read"});
    check(data === expected, $sformatf("%s: read %h, expected %h", what, data, expected));
  endtask

  task automatic idle(input integer cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // Past the next rising edge, where registered outputs such as irq update
  task automatic next_cycle();
    @(posedge clk);
    #1;
  endtask

  // One-cycle pulses of the side inputs, driven between falling edges
  task automatic queue_load(input bit len_err, input bit dropped, input bit half);
    @(negedge clk);
    load_done    = 1'b1;
    load_len_err = len_err;
    load_dropped = dropped;
    load_half    = half;
    @(negedge clk);
    load_done = 1'b0;
  endtask

  task automatic queue_pop();
    @(negedge clk);
    pop = 1'b1;
    @(negedge clk);
    pop = 1'b0;
  endtask

  task automatic queue_mark();
    @(negedge clk);
    mark_oldest = 1'b1;
    @(negedge clk);
    mark_oldest = 1'b0;
  endtask

  task automatic status_push(input [31:0] word);
    @(negedge clk);
    stat_push      = 1'b1;
    stat_push_data = word;
    @(negedge clk);
    stat_push = 1'b0;
  endtask

  task automatic reset_block(input integer cycles);
    @(negedge clk);
    rst_n = 1'b0;
    #1;
    check(pready === 1'b0, "pready high in the first reset cycle");
    check(irq === 1'b0, "irq high in the first reset cycle");
    repeat (cycles) @(negedge clk);
    check(pready === 1'b0, "pready high in reset");
    check(irq === 1'b0, "irq high in reset");
    rst_n = 1'b1;
  endtask

  // Staged modes
  typedef struct {
    bit [5:0]  n;
    bit [2:0]  r;
    bit [2:0]  p;
    bit [4:0]  cap;
    bit        early_stop;
    bit        bypass_en;
    bit [4:0]  threshold;
    bit [63:0] alpha;
    bit [79:0] beta;
  } mode_t;

  typedef struct {
    bit [31:0] word;
    bit        legal;
  } mode_case_t;

  function automatic [31:0] mode_word(input mode_t m);
    mode_word = {6'd0, m.bypass_en, m.early_stop, 3'd0, m.cap, 1'b0, m.p, 1'b0, m.r, 2'd0, m.n};
  endfunction

  function automatic [31:0] beta_word(input mode_t m, input integer index);
    integer h;
    beta_word = 32'd0;
    for (h = 0; h < 4; h = h + 1) beta_word[8*h+:5] = m.beta[5*(4*index+h)+:5];
  endfunction

  function automatic [`TSR_MODE_W-1:0] mode_vector(input mode_t m);
    integer h;
    mode_vector = {`TSR_MODE_W{1'b0}};
    mode_vector[`TSR_MODE_N] = m.n;
    mode_vector[`TSR_MODE_R] = m.r;
    mode_vector[`TSR_MODE_P] = m.p;
    mode_vector[`TSR_MODE_CAP] = m.cap;
    mode_vector[`TSR_MODE_ES] = m.early_stop;
    mode_vector[`TSR_MODE_BYP] = m.bypass_en;
    mode_vector[`TSR_MODE_THR] = m.threshold;
    for (h = 0; h < 16; h = h + 1) begin
      mode_vector[`TSR_MODE_ALPHA_LSB+4*h+:4] = m.alpha[4*h+:4];
      mode_vector[`TSR_MODE_BETA_LSB+5*h+:5]  = m.beta[5*h+:5];
    end
  endfunction

  function automatic mode_t random_mode();
    mode_t  m;
    integer h;
    m.n = 6'd32 + 6'($urandom_range(31));
    m.r = 3'(3 + 2 * $urandom_range(2));
    m.p = 3'(3 + $urandom_range(2));
    m.cap = 5'(1 + $urandom_range(15));
    m.early_stop = 1'($urandom_range(1));
    m.bypass_en = 1'($urandom_range(1));
    m.threshold = 5'($urandom_range(31));
    m.alpha = {$urandom, $urandom};
    for (h = 0; h < 16; h = h + 1) m.beta[5*h+:5] = 5'($urandom_range(31));
    return m;
  endfunction

  task automatic stage_mode(input mode_t m);
    apb_write(MODE, mode_word(m), 4'hF, 1'b0, "stage MODE");
    apb_write(BYPASS, {27'd0, m.threshold}, 4'hF, 1'b0, "stage BYPASS");
    apb_write(ALPHA0, m.alpha[31:0], 4'hF, 1'b0, "stage ALPHA0");
    apb_write(ALPHA1, m.alpha[63:32], 4'hF, 1'b0, "stage ALPHA1");
    apb_write(BETA0, beta_word(m, 0), 4'hF, 1'b0, "stage BETA0");
    apb_write(BETA1, beta_word(m, 1), 4'hF, 1'b0, "stage BETA1");
    apb_write(BETA2, beta_word(m, 2), 4'hF, 1'b0, "stage BETA2");
    apb_write(BETA3, beta_word(m, 3), 4'hF, 1'b0, "stage BETA3");
  endtask

  function automatic [31:0] level_word(input [2:0] jobs, input [3:0] words, input bit busy);
    level_word = {15'd0, busy, 4'd0, words, 5'd0, jobs};
  endfunction

  function automatic bit [31:0] random_status(input bit [7:0] tag);
    random_status = {
      10'd0, 6'($urandom), 1'($urandom), 1'($urandom), 1'($urandom), 5'($urandom), tag
    };
  endfunction

  // Tests
  mode_t         modes  [0:3];
  mode_t         staged;
  reg     [31:0] data;
  reg     [31:0] words  [0:7];
  bit            error;
  integer        k;
  integer        pulses;

  task automatic test_reset_values();
    expect_read(ID, `TSR_ID_VALUE, "ID");
    expect_read(VERSION, RELEASE_1_0, "VERSION");
    expect_read(MODE, MODE_RESET, "MODE reset");
    expect_read(BYPASS, 32'd31, "BYPASS reset");
    expect_read(ALPHA0, 32'd0, "ALPHA0 reset");
    expect_read(ALPHA1, 32'd0, "ALPHA1 reset");
    expect_read(BETA0, 32'd0, "BETA0 reset");
    expect_read(BETA1, 32'd0, "BETA1 reset");
    expect_read(BETA2, 32'd0, "BETA2 reset");
    expect_read(BETA3, 32'd0, "BETA3 reset");
    expect_read(SUBMIT, 32'd0, "SUBMIT reads zero");
    expect_read(ABORT, 32'd0, "ABORT reads zero");
    expect_read(STATUS, 32'd0, "STATUS empty after reset");
    expect_read(LEVEL, 32'd0, "LEVEL reset");
    expect_read(IRQ_ST, 32'd0, "IRQ_ST reset");
    expect_read(IRQ_EN, 32'd0, "IRQ_EN reset");
    check(irq === 1'b0, "irq after reset");
    check(abort_pulses == 0, "abort pulse after reset");
  endtask

  task automatic test_address_map();
    apb_read(12'h040, data, error);
    check(error && data === 32'd0, "read of 0x040");
    apb_read(12'h04C, data, error);
    check(error && data === 32'd0, "read of 0x04C");
    apb_read(12'hFFC, data, error);
    check(error && data === 32'd0, "read of 0xFFC");
    apb_write(12'h04C, 32'hFFFF_FFFF, 4'hF, 1'b1, "write to 0x04C");
    apb_write(12'h804, 32'h0000_0020, 4'hF, 1'b1, "write to 0x804");
    expect_read(MODE, MODE_RESET, "MODE after an aliased unmapped write");

    // Address bits 1:0 are ignored
    apb_read(12'h003, data, error);
    check(!error && data === `TSR_ID_VALUE, "ID at 0x003");

    // Writes to read-only registers are ignored without error
    apb_write(ID, 32'h0, 4'hF, 1'b0, "write to ID");
    expect_read(ID, `TSR_ID_VALUE, "ID after write");
    apb_write(VERSION, 32'hFFFF_FFFF, 4'hF, 1'b0, "write to VERSION");
    expect_read(VERSION, RELEASE_1_0, "VERSION after write");
    apb_write(LEVEL, 32'hFFFF_FFFF, 4'hF, 1'b0, "write to LEVEL");
    expect_read(LEVEL, 32'd0, "LEVEL after write");
    apb_write(STATUS, 32'hFFFF_FFFF, 4'hF, 1'b0, "write to STATUS");
  endtask

  task automatic test_byte_enables();
    apb_write(ALPHA0, 32'hFFFF_FFFF, 4'hF, 1'b0, "ALPHA0 all ones");
    apb_write(ALPHA0, 32'h1234_5678, 4'b0101, 1'b0, "ALPHA0 bytes 0 and 2");
    expect_read(ALPHA0, 32'hFF34_FF78, "ALPHA0 strobes 0101");
    apb_write(ALPHA1, 32'hA5A5_A5A5, 4'b1000, 1'b0, "ALPHA1 byte 3");
    expect_read(ALPHA1, 32'hA500_0000, "ALPHA1 strobe 1000");
    apb_write(ALPHA1, 32'h5A5A_5A5A, 4'b0000, 1'b0, "ALPHA1 no strobes");
    expect_read(ALPHA1, 32'hA500_0000, "ALPHA1 without strobes");

    apb_write(BETA0, 32'hFFFF_FFFF, 4'hF, 1'b0, "BETA0 all ones");
    expect_read(BETA0, 32'h1F1F_1F1F, "BETA0 unused bits");
    apb_write(BETA1, 32'h0102_0304, 4'b0110, 1'b0, "BETA1 bytes 1 and 2");
    expect_read(BETA1, 32'h0002_0300, "BETA1 strobes 0110");
    apb_write(BETA2, 32'h1E1D_1C1B, 4'b1001, 1'b0, "BETA2 bytes 0 and 3");
    expect_read(BETA2, 32'h1E00_001B, "BETA2 strobes 1001");
    apb_write(BETA3, 32'hE0E0_E0E1, 4'hF, 1'b0, "BETA3 high bits");
    expect_read(BETA3, 32'h0000_0001, "BETA3 keeps five bits per byte");

    apb_write(MODE, 32'hFFFF_FF20, 4'b0001, 1'b0, "MODE byte 0");
    expect_read(MODE, 32'h0108_4720, "MODE N=32 by byte 0");
    apb_write(MODE, 32'h0000_5300, 4'b0010, 1'b0, "MODE byte 1");
    expect_read(MODE, 32'h0108_5320, "MODE R=3 P=5 by byte 1");
    apb_write(MODE, 32'hFFFF_FFFF, 4'b1100, 1'b0, "MODE bytes 2 and 3");
    expect_read(MODE, 32'h031F_5320, "MODE bytes 2 and 3 keep only fields");
    apb_write(BYPASS, 32'hFFFF_FF07, 4'b0001, 1'b0, "BYPASS byte 0");
    expect_read(BYPASS, 32'h0000_0007, "BYPASS threshold");
    apb_write(BYPASS, 32'hFFFF_FF1F, 4'b1110, 1'b0, "BYPASS upper bytes");
    expect_read(BYPASS, 32'h0000_0007, "BYPASS upper bytes ignored");

    apb_write(IRQ_EN, 32'hFFFF_FFFF, 4'b1110, 1'b0, "IRQ_EN without byte 0");
    expect_read(IRQ_EN, 32'd0, "IRQ_EN unchanged");
    apb_write(IRQ_EN, 32'hFFFF_FFFA, 4'b0001, 1'b0, "IRQ_EN byte 0");
    expect_read(IRQ_EN, 32'h0000_000A, "IRQ_EN four bits");
    apb_write(IRQ_EN, 32'h0, 4'hF, 1'b0, "IRQ_EN clear");
  endtask

  task automatic test_submit_and_full();
    for (k = 0; k < 4; k = k + 1) begin
      modes[k] = random_mode();
      stage_mode(modes[k]);
      if (k == 0) $display("tb_host_unit: first mode %h", mode_word(modes[k]));
      expect_read(MODE, mode_word(modes[k]), "staged MODE");
      apb_write(SUBMIT, 32'hFFFF_FF00 | 32'(8'hA0 + k), 4'b0000, 1'b0, "submit");
      expect_read(LEVEL, level_word(3'(k + 1), 0, 0), "LEVEL.JOBS after submit");
      check(head_tag === 8'hA0 && head_mode === mode_vector(modes[0]), "head is the first job");
    end
    check(job_full === 1'b1, "queue full after four submits");
    expect_read(IRQ_ST, 32'd0, "no cause after legal submits");

    // A fifth submit is refused
    apb_write(SUBMIT, 32'h0000_00EE, 4'hF, 1'b1, "submit to a full queue");
    expect_read(LEVEL, level_word(4, 0, 0), "LEVEL.JOBS after refused submit");
    expect_read(IRQ_ST, 32'h0000_0002, "SUBMIT_OVF set");

    // Load side walks the jobs in order
    check(load_valid && load_n === modes[0].n && !load_marked, "load side at job 0");
    queue_load(1'b1, 1'b0, 1'b1);
    check(head_loaded && head_len_err && !head_dropped && head_half, "job 0 loaded with fields");
    check(load_valid && load_n === modes[1].n, "load side at job 1");
    queue_load(1'b0, 1'b1, 1'b0);
    check(load_valid && load_n === modes[2].n, "load side at job 2");

    // Marking the oldest unmarked entries
    check(any_unmarked && !head_marked, "nothing marked yet");
    queue_mark();
    check(head_marked && !load_marked && any_unmarked, "job 0 marked");
    queue_mark();
    queue_mark();
    check(load_marked, "job 2 marked, seen on the load side");

    // Pop in order, each entry with its own tag, mode and load fields
    queue_pop();
    check(head_tag === 8'hA1 && head_mode === mode_vector(modes[1]), "head is job 1 after pop");
    check(head_loaded && !head_len_err && head_dropped && !head_half && head_marked,
          "job 1 fields at head");
    expect_read(LEVEL, level_word(3, 0, 0), "LEVEL.JOBS after pop");

    // A submit meeting a pop in its access cycle is still refused
    staged = random_mode();
    stage_mode(staged);
    apb_write(SUBMIT, 32'h0000_00A4, 4'hF, 1'b0, "refill to four");
    check(job_full === 1'b1, "full again");
    apb_setup(1'b1, SUBMIT, 32'h0000_00A5, 4'hF);
    apb_access();
    pop = 1'b1;
    check(pslverr === 1'b1 && job_push === 1'b0, "submit refused while a pop frees an entry");
    apb_finish();
    pop = 1'b0;
    expect_read(LEVEL, level_word(3, 0, 0), "pop took effect, submit did not");
    apb_write(SUBMIT, 32'h0000_00A5, 4'hF, 1'b0, "submit after the pop");
    expect_read(LEVEL, level_word(4, 0, 0), "submit accepted a cycle later");
    apb_write(IRQ_ST, 32'h2, 4'h1, 1'b0, "clear SUBMIT_OVF");
    expect_read(IRQ_ST, 32'h0, "SUBMIT_OVF cleared");

    // Drain: jobs 2, 3, A4, A5 in order
    check(head_tag === 8'hA2 && head_mode === mode_vector(modes[2]), "head is job 2");
    queue_load(1'b0, 1'b0, 1'b1);
    queue_pop();
    check(head_tag === 8'hA3 && head_mode === mode_vector(modes[3]) && !head_marked,
          "head is job 3, unmarked");
    check(load_valid && load_n === modes[3].n && !load_marked, "load side at job 3");
    queue_load(1'b0, 1'b0, 1'b0);
    queue_pop();
    check(head_tag === 8'hA4 && head_mode === mode_vector(staged), "head is job A4");
    queue_load(1'b0, 1'b0, 1'b0);
    queue_pop();
    check(head_tag === 8'hA5 && head_mode === mode_vector(staged), "head is job A5");
    queue_load(1'b0, 1'b0, 1'b0);
    queue_pop();
    check(!head_valid && !load_valid && !any_unmarked && job_count == 0, "queue empty");
  endtask

  task automatic test_mark_with_pop();
    // Three jobs, the first loaded
    for (k = 0; k < 3; k = k + 1) apb_write(SUBMIT, 32'(8'hB0 + k), 4'hF, 1'b0, "submit B");
    queue_load(1'b0, 1'b0, 1'b0);

    // Pop the unmarked head and mark in the same cycle: the mark goes to the next job
    @(negedge clk);
    pop = 1'b1;
    mark_oldest = 1'b1;
    @(negedge clk);
    pop = 1'b0;
    mark_oldest = 1'b0;
    check(head_tag === 8'hB1 && head_marked && any_unmarked && job_count == 2,
          "mark with pop skips the popped head");
    check(!head_loaded && load_valid && load_marked, "marked job B1 waits on the load side");

    // Load B1; pop the marked head with a mark: B2 is marked
    queue_load(1'b0, 1'b1, 1'b0);
    @(negedge clk);
    pop = 1'b1;
    mark_oldest = 1'b1;
    @(negedge clk);
    pop = 1'b0;
    mark_oldest = 1'b0;
    check(head_tag === 8'hB2 && head_marked && !any_unmarked && job_count == 1,
          "mark with pop of a marked head");

    // Mark with nothing unmarked changes nothing
    queue_mark();
    check(head_marked && !any_unmarked && job_count == 1, "mark with no target");

    // A job pushed later is unmarked
    apb_write(SUBMIT, 32'h0000_00B3, 4'hF, 1'b0, "submit B3");
    check(any_unmarked && job_count == 2, "new job is unmarked");

    // Load and pop of the unloaded head in one cycle: B3 becomes an unloaded head
    @(negedge clk);
    pop = 1'b1;
    load_done = 1'b1;
    @(negedge clk);
    pop = 1'b0;
    load_done = 1'b0;
    check(head_tag === 8'hB3 && !head_loaded && load_valid && !load_marked && !head_marked,
          "load and pop in one cycle");
    queue_mark();
    check(head_marked && load_marked && !any_unmarked, "B3 marked");
    queue_load(1'b0, 1'b1, 1'b1);
    check(head_loaded && head_dropped && head_half, "B3 loaded and dropped");
    queue_pop();
    check(!head_valid && job_count == 0 && !load_valid, "queue empty after B3");

    // Pop and mark of the only job: no target, and the next job is unmarked
    apb_write(SUBMIT, 32'h0000_00B4, 4'hF, 1'b0, "submit B4");
    queue_load(1'b0, 1'b0, 1'b0);
    @(negedge clk);
    pop = 1'b1;
    mark_oldest = 1'b1;
    @(negedge clk);
    pop = 1'b0;
    mark_oldest = 1'b0;
    check(!head_valid && !any_unmarked, "mark with pop of the only job");
    apb_write(SUBMIT, 32'h0000_00B5, 4'hF, 1'b0, "submit B5");
    check(head_tag === 8'hB5 && !head_marked && any_unmarked && !load_marked,
          "job after an empty mark is unmarked");
    queue_load(1'b0, 1'b0, 1'b0);
    queue_pop();
  endtask

  task automatic test_status_queue();
    for (k = 0; k < 3; k = k + 1) begin
      words[k] = random_status(8'(k));
      status_push(words[k]);
    end
    words[3] = random_status(8'd3) | VALID;
    status_push(words[3]);
    expect_read(LEVEL, level_word(0, 4, 0), "LEVEL.STATUS_LEVEL four");
    expect_read(IRQ_ST, 32'h0000_0001, "STATUS_AVAIL with words queued");
    for (k = 0; k < 4; k = k + 1) begin
      expect_read(STATUS, words[k] | VALID, "STATUS word in order");
    end
    expect_read(LEVEL, level_word(0, 0, 0), "status queue drained");
    expect_read(STATUS, 32'd0, "empty STATUS read");
    expect_read(LEVEL, level_word(0, 0, 0), "empty read changes nothing");
    expect_read(IRQ_ST, 32'd0, "STATUS_AVAIL clear");

    // A push meeting the read of an empty queue is kept
    words[0] = random_status(8'h40);
    apb_setup(1'b0, STATUS, 32'd0, 4'd0);
    apb_access();
    stat_push = 1'b1;
    stat_push_data = words[0];
    check(prdata === 32'd0 && !stat_pop, "empty read with a push returns VALID clear");
    apb_finish();
    stat_push = 1'b0;
    expect_read(LEVEL, level_word(0, 1, 0), "pushed word kept");

    // A push meeting the read of a non-empty queue
    words[1] = random_status(8'h41);
    apb_setup(1'b0, STATUS, 32'd0, 4'd0);
    apb_access();
    stat_push = 1'b1;
    stat_push_data = words[1];
    check(prdata === (words[0] | VALID), "read with a push returns the head");
    apb_finish();
    stat_push = 1'b0;
    expect_read(LEVEL, level_word(0, 1, 0), "push and pop together");
    expect_read(STATUS, words[1] | VALID, "pushed word follows");

    // Fill all eight
    for (k = 0; k < 8; k = k + 1) begin
      words[k] = random_status(8'(8'h50 + k));
      status_push(words[k]);
    end
    check(stat_full === 1'b1, "status queue full");
    expect_read(LEVEL, level_word(0, 8, 0), "LEVEL.STATUS_LEVEL eight");
    apb_write(STATUS, 32'd0, 4'hF, 1'b0, "write to STATUS");
    expect_read(LEVEL, level_word(0, 8, 0), "write to STATUS pops nothing");
    for (k = 0; k < 8; k = k + 1) begin
      expect_read(STATUS, words[k] | VALID, "full queue drains in order");
    end
    expect_read(STATUS, 32'd0, "empty again");
  endtask

  task automatic test_interrupts();
    // STATUS_AVAIL follows the queue and is masked by IRQ_EN
    status_push(32'h0000_0077);
    idle(2);
    check(irq === 1'b0, "irq masked");
    apb_write(IRQ_EN, 32'h1, 4'h1, 1'b0, "enable STATUS_AVAIL");
    next_cycle();
    check(irq === 1'b1, "irq on STATUS_AVAIL");
    apb_write(IRQ_ST, 32'hF, 4'h1, 1'b0, "W1C cannot clear STATUS_AVAIL");
    expect_read(IRQ_ST, 32'h1, "STATUS_AVAIL ignores the write");
    expect_read(STATUS, 32'h8000_0077, "pop the word");
    next_cycle();
    check(irq === 1'b0, "irq falls with the queue");

    // Submit overflow
    for (k = 0; k < 4; k = k + 1) apb_write(SUBMIT, 32'(8'hC0 + k), 4'hF, 1'b0, "submit C");
    apb_write(SUBMIT, 32'h0000_00C4, 4'hF, 1'b1, "overflow");
    apb_write(IRQ_EN, 32'h2, 4'h1, 1'b0, "enable SUBMIT_OVF");
    next_cycle();
    check(irq === 1'b1, "irq on SUBMIT_OVF");
    apb_write(IRQ_ST, 32'h2, 4'h0, 1'b0, "W1C without strobe");
    expect_read(IRQ_ST, 32'h2, "SUBMIT_OVF kept without strobe");
    apb_write(IRQ_ST, 32'h4, 4'h1, 1'b0, "W1C of another bit");
    expect_read(IRQ_ST, 32'h2, "SUBMIT_OVF kept");
    apb_write(IRQ_ST, 32'h2, 4'h1, 1'b0, "W1C SUBMIT_OVF");
    expect_read(IRQ_ST, 32'h0, "SUBMIT_OVF cleared");
    next_cycle();
    check(irq === 1'b0, "irq after clear");

    // Length error, and its set winning over a clear in the same cycle
    @(negedge clk);
    len_err_event = 1'b1;
    @(negedge clk);
    len_err_event = 1'b0;
    expect_read(IRQ_ST, 32'h4, "LEN_ERR set");
    check(irq === 1'b0, "LEN_ERR masked");
    apb_write(IRQ_EN, 32'h4, 4'h1, 1'b0, "enable LEN_ERR");
    next_cycle();
    check(irq === 1'b1, "irq on LEN_ERR");
    apb_write(IRQ_ST, 32'h4, 4'h1, 1'b0, "W1C LEN_ERR");
    next_cycle();
    check(irq === 1'b0, "LEN_ERR cleared");
    apb_setup(1'b1, IRQ_ST, 32'h4, 4'h1);
    apb_access();
    len_err_event = 1'b1;
    apb_finish();
    len_err_event = 1'b0;
    expect_read(IRQ_ST, 32'h4, "set wins over clear");
    apb_write(IRQ_ST, 32'hF, 4'hF, 1'b0, "clear all");

    // Mode error
    apb_write(IRQ_EN, 32'h8, 4'h1, 1'b0, "enable MODE_ERR");
    queue_load(1'b0, 1'b0, 1'b0);
    queue_pop();
    apb_write(MODE, 32'h0108_471F, 4'hF, 1'b0, "N=31");
    apb_write(SUBMIT, 32'h0000_00D0, 4'hF, 1'b1, "submit with N=31");
    expect_read(IRQ_ST, 32'h8, "MODE_ERR set");
    next_cycle();
    check(irq === 1'b1, "irq on MODE_ERR");
    apb_write(IRQ_ST, 32'h8, 4'h1, 1'b0, "W1C MODE_ERR");
    next_cycle();
    check(irq === 1'b0, "MODE_ERR cleared");

    // Both causes of one refused submit
    for (k = 0; k < 3; k = k + 1) begin
      queue_load(1'b0, 1'b0, 1'b0);
      queue_pop();
    end
    check(job_count == 0, "C jobs drained");
    apb_write(MODE, MODE_RESET, 4'hF, 1'b0, "MODE back to reset value");
    apb_write(IRQ_EN, 32'h0, 4'h1, 1'b0, "disable all");
    apb_write(IRQ_ST, 32'hF, 4'h1, 1'b0, "clear all");
  endtask

  task automatic test_mode_checks();
    mode_case_t cases[$];
    integer jobs;

    cases.push_back('{32'h0108_471F, 1'b0});  // N 31
    cases.push_back('{32'h0108_4700, 1'b0});  // N 0
    cases.push_back('{32'h0108_4720, 1'b1});  // N 32
    cases.push_back('{32'h0108_443F, 1'b0});  // R 4
    cases.push_back('{32'h0108_413F, 1'b0});  // R 1
    cases.push_back('{32'h0108_403F, 1'b0});  // R 0
    cases.push_back('{32'h0108_433F, 1'b1});  // R 3
    cases.push_back('{32'h0108_453F, 1'b1});  // R 5
    cases.push_back('{32'h0108_273F, 1'b0});  // P 2
    cases.push_back('{32'h0108_673F, 1'b0});  // P 6
    cases.push_back('{32'h0108_773F, 1'b0});  // P 7
    cases.push_back('{32'h0108_373F, 1'b1});  // P 3
    cases.push_back('{32'h0108_573F, 1'b1});  // P 5
    cases.push_back('{32'h0100_473F, 1'b0});  // CAP 0
    cases.push_back('{32'h0111_473F, 1'b0});  // CAP 17
    cases.push_back('{32'h011F_473F, 1'b0});  // CAP 31
    cases.push_back('{32'h0110_473F, 1'b1});  // CAP 16
    cases.push_back('{32'h0001_473F, 1'b1});  // CAP 1, no early stop
    cases.push_back('{32'h0208_473F, 1'b1});  // bypass, no early stop

    jobs = 0;
    foreach (cases[c]) begin
      apb_write(MODE, cases[c].word, 4'hF, 1'b0, "stage mode case");
      apb_write(SUBMIT, 32'(c), 4'hF, !cases[c].legal, $sformatf("submit mode %h", cases[c].word));
      if (cases[c].legal) jobs = jobs + 1;
      expect_read(IRQ_ST, cases[c].legal ? 32'h0 : 32'h8, $sformatf("MODE_ERR for %h", cases[c].word
                  ));
      expect_read(LEVEL, level_word(3'(jobs), 0, 0), "no push on a mode error");
      apb_write(IRQ_ST, 32'h8, 4'h1, 1'b0, "clear MODE_ERR");
      if (cases[c].legal) begin
        check(
            head_mode[`TSR_MODE_N] === cases[c].word[5:0] &&
                  head_mode[`TSR_MODE_R] === cases[c].word[10:8] &&
                  head_mode[`TSR_MODE_P] === cases[c].word[14:12] &&
                  head_mode[`TSR_MODE_CAP] === cases[c].word[20:16] &&
                  head_mode[`TSR_MODE_ES] === cases[c].word[24] &&
                  head_mode[`TSR_MODE_BYP] === cases[c].word[25] && head_tag === 8'(c),
            "legal mode reaches the queue");
        queue_load(1'b0, 1'b0, 1'b0);
        queue_pop();
        jobs = jobs - 1;
      end
    end

    // Mode error and overflow together set both causes
    for (k = 0; k < 4; k = k + 1) apb_write(SUBMIT, 32'(k), 4'hF, 1'b0, "fill");
    apb_write(MODE, 32'h0108_471F, 4'hF, 1'b0, "N=31");
    apb_write(SUBMIT, 32'h0, 4'hF, 1'b1, "full and illegal");
    expect_read(IRQ_ST, 32'hA, "SUBMIT_OVF and MODE_ERR");
    apb_write(MODE, MODE_RESET, 4'hF, 1'b0, "MODE back to reset value");
  endtask

  task automatic test_abort();
    pulses = abort_pulses;
    apb_write(ABORT, 32'h1, 4'hF, 1'b0, "abort");
    check(abort_req === 1'b1, "abort_req in the cycle after the access");
    @(posedge clk);
    #1;
    check(abort_req === 1'b0, "abort_req is one cycle");
    check(abort_pulses == pulses + 1, "one abort pulse");
    apb_write(ABORT, 32'hFFFF_FFFE, 4'hF, 1'b0, "abort write of bit 0 clear");
    apb_write(ABORT, 32'h1, 4'h0, 1'b0, "abort without strobes");
    apb_write(ABORT, 32'h1, 4'h2, 1'b0, "abort with strobe 1 only");
    apb_read(ABORT, data, error);
    check(!error && data === 32'd0, "ABORT reads zero");
    idle(2);
    check(abort_pulses == pulses + 3, "abort pulses counted regardless of strobes");
    apb_write(ABORT, 32'h1, 4'hF, 1'b0, "abort");
    apb_write(ABORT, 32'h1, 4'hF, 1'b0, "abort back to back");
    idle(2);
    check(abort_pulses == pulses + 5, "back-to-back aborts give two pulses");
  endtask

  task automatic test_decoding_and_reset();
    decoding = 1'b1;
    expect_read(LEVEL, level_word(4, 0, 1), "LEVEL.DECODING");
    decoding = 1'b0;

    // Everything busy, then reset
    status_push(32'h0000_0123);
    apb_write(IRQ_EN, 32'hF, 4'h1, 1'b0, "enable all");
    apb_write(ALPHA0, 32'h89AB_CDEF, 4'hF, 1'b0, "ALPHA0");
    apb_write(BETA2, 32'h0F0F_0F0F, 4'hF, 1'b0, "BETA2");
    apb_write(BYPASS, 32'h3, 4'hF, 1'b0, "BYPASS");
    apb_write(MODE, 32'h0001_5320, 4'hF, 1'b0, "MODE");
    next_cycle();
    check(irq === 1'b1, "irq before reset");
    reset_block(4);

    // A transfer starting in the first cycle after reset is taken
    paddr   = MODE;
    pwrite  = 1'b1;
    pwdata  = 32'h0108_4721;
    pstrb   = 4'hF;
    psel    = 1'b1;
    penable = 1'b0;
    apb_access();
    check(pready === 1'b1 && pslverr === 1'b0, "write in the first cycle after reset");
    apb_finish();
    expect_read(MODE, 32'h0108_4721, "first write after reset taken");
    apb_write(MODE, MODE_RESET, 4'hF, 1'b0, "MODE back to reset value");
    test_reset_values();
    check(!head_valid && !load_valid && stat_empty, "queues empty after reset");
  endtask

  initial begin
    if ($value$plusargs("seed=%d", k)) void'($urandom(k));

    repeat (3) @(negedge clk);
    check(pready === 1'b0 && irq === 1'b0, "pready and irq low in reset");
    rst_n = 1'b1;

    test_reset_values();
    test_address_map();
    test_byte_enables();
    reset_block(2);
    test_submit_and_full();
    test_mark_with_pop();
    test_status_queue();
    test_interrupts();
    test_mode_checks();
    test_abort();
    test_decoding_and_reset();

    if (failed == 0 && passed > 0) begin
      $display("tb_host_unit: %0d passed, %0d failed", passed, failed);
      $display("TEST PASSED tb_host");
    end else begin
      $display("tb_host_unit: %0d passed, %0d failed", passed, failed);
      $error("TEST FAILED tb_host_unit: %0d checks failed", failed);
    end
    $finish;
  end

  // Watchdog
  initial begin
    #2000000;
    $error("TEST FAILED tb_host_unit: watchdog");
    $finish;
  end

endmodule
