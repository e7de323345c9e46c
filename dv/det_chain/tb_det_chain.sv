// Chained test: read detector, retry engine and decoder on read passes of one encoded page

module tb_det_chain;

  localparam int ENGINES = 4;
  localparam int SLOTS = 2;
  localparam int MAX_REGS = 32;
  localparam int MAX_PASSES = 4;
  localparam int MAX_IN = 4096;
  localparam int MAX_LINK = 4096;
  localparam int MAX_MID = 4096;
  localparam int MAX_OUT = 1024;
  localparam int MAX_SENT = 128;
  localparam int MAX_REPORTS = 10;
  localparam int IRQ_FALL_CYCLES = 4;
  localparam int DRAIN_CYCLES = 64;

  // Detector registers
  localparam logic [11:0] DetId = 12'h000;
  localparam logic [11:0] DetVersion = 12'h004;
  localparam logic [11:0] DetShape = 12'h008;
  localparam logic [11:0] DetSubmit = 12'h050;
  localparam logic [11:0] DetStatus = 12'h054;
  localparam logic [11:0] DetLevel = 12'h058;
  localparam logic [11:0] DetIrqStatus = 12'h05C;
  localparam logic [11:0] DetIrqEnable = 12'h060;
  localparam logic [31:0] DetIdValue = 32'h5453_4431;
  localparam logic [31:0] DetVersionValue = 32'h0000_0100;

  // Retry engine registers
  localparam logic [11:0] RetryId = 12'h000;
  localparam logic [11:0] RetryJobCtrl = 12'h008;
  localparam logic [11:0] RetryJobScale = 12'h00C;
  localparam logic [11:0] RetryJobCells = 12'h010;
  localparam logic [11:0] RetrySubmit = 12'h014;
  localparam logic [11:0] RetryStatus = 12'h018;
  localparam logic [11:0] RetryFlips = 12'h01C;
  localparam logic [11:0] RetryMag = 12'h020;
  localparam logic [11:0] RetryLevel = 12'h024;
  localparam logic [11:0] RetryIrqStatus = 12'h028;
  localparam logic [11:0] RetryIrqEnable = 12'h02C;
  localparam logic [11:0] RetrySlot0 = 12'h040;
  localparam logic [31:0] RetryIdValue = 32'h5453_4331;

  // Decoder registers
  localparam logic [11:0] DecId = 12'h000;
  localparam logic [11:0] DecSubmit = 12'h028;
  localparam logic [11:0] DecStatus = 12'h030;
  localparam logic [11:0] DecLevel = 12'h034;
  localparam logic [11:0] DecIrqStatus = 12'h038;
  localparam logic [11:0] DecIrqEnable = 12'h03C;
  localparam logic [31:0] DecIdValue = 32'h5453_5231;
  localparam int DecConvergedBit = 13;

  localparam logic [31:0] IrqStatusAvail = 32'h1;

  logic clk;
  logic rst_n;
  int   errors = 0;
  int   reports = 0;

  // The bus models sample one time unit after the falling edge, well inside the low phase.
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) tb_pkg::cycle <= tb_pkg::cycle + 1;

  // Case
  int seed;
  int source_stall;
  int sink_stall;
  int watchdog = 0;
  int decoder_delay;
  bit through;
  int det_reg_count = 0;
  int dec_reg_count = 0;
  logic [11:0] det_reg_addr[MAX_REGS];
  logic [31:0] det_reg_data[MAX_REGS];
  logic [11:0] dec_reg_addr[MAX_REGS];
  logic [31:0] dec_reg_data[MAX_REGS];

  int passes = 0;
  logic [7:0] det_tag[MAX_PASSES];
  logic [31:0] job_ctrl[MAX_PASSES];
  logic [31:0] job_scale[MAX_PASSES];
  logic [31:0] job_cells[MAX_PASSES];
  logic [7:0] retry_tag[MAX_PASSES];
  logic [7:0] dec_tag[MAX_PASSES];
  int pass_in[MAX_PASSES];
  int pass_link[MAX_PASSES];
  int pass_mid[MAX_PASSES];
  int pass_out[MAX_PASSES];

  // Expected statuses; a pass with no decoder job keeps its dec_status entry unused
  int det_status_count = 0;
  int retry_status_count = 0;
  int dec_status_count = 0;
  logic [31:0] det_status[MAX_PASSES];
  logic [31:0] retry_status[MAX_PASSES];
  logic [31:0] retry_flips[MAX_PASSES];
  logic [31:0] retry_mag[MAX_PASSES];
  logic [31:0] retry_slot[MAX_PASSES];
  logic [31:0] dec_status[MAX_PASSES];

  int in_total = 0;
  int link_total = 0;
  int mid_total = 0;
  int out_total = 0;
  int sent_total = 0;
  logic [65:0] in_beat[MAX_IN];
  logic [65:0] link_beat[MAX_LINK];
  logic [65:0] mid_beat[MAX_MID];
  logic [65:0] out_beat[MAX_OUT];
  logic [63:0] sent_beat[MAX_SENT];

  // Stream positions at the end of each pass, and where the last decoder job's output starts
  int in_end[MAX_PASSES];
  int link_end[MAX_PASSES];
  int mid_end[MAX_PASSES];
  int out_end[MAX_PASSES];
  int last_decoded;
  int sent_start;
  int page_w;

  task automatic fail_load(input string what);
    $display("ERROR: vector file: %0s", what);
    $error("tb_det_chain FAILED: could not read the vectors");
    $finish;
  endtask

  task automatic load(input string file_name);
    int fd;
    int got;
    string word;
    logic [63:0] field[10];
    bit seen_end = 1'b0;
    fd = $fopen(file_name, "r");
    if (fd == 0) fail_load({"cannot open ", file_name});
    while (!seen_end) begin
      got = $fscanf(fd, "%s", word);
      if (got != 1) fail_load("ends without its end line");
      case (word)
        "config": begin
          got = $fscanf(fd, "%h %h %h %h %h %h", field[0], field[1], field[2], field[3], field[4],
                        field[5]);
          if (got != 6) fail_load("bad config line");
          seed = int'(field[0]);
          source_stall = int'(field[1]);
          sink_stall = int'(field[2]);
          watchdog = int'(field[3]);
          decoder_delay = int'(field[4]);
          through = field[5][0];
        end
        "det_reg", "dec_reg": begin
          got = $fscanf(fd, "%h %h", field[0], field[1]);
          if (got != 2) fail_load({"bad ", word, " line"});
          if (word == "det_reg") begin
            if (det_reg_count == MAX_REGS) fail_load("too many detector registers");
            det_reg_addr[det_reg_count] = field[0][11:0];
            det_reg_data[det_reg_count] = field[1][31:0];
            det_reg_count++;
          end else begin
            if (dec_reg_count == MAX_REGS) fail_load("too many decoder registers");
            dec_reg_addr[dec_reg_count] = field[0][11:0];
            dec_reg_data[dec_reg_count] = field[1][31:0];
            dec_reg_count++;
          end
        end
        "pass": begin
          got = $fscanf(
              fd,
              "%h %h %h %h %h %h %h %h %h %h",
              field[0],
              field[1],
              field[2],
              field[3],
              field[4],
              field[5],
              field[6],
              field[7],
              field[8],
              field[9]
          );
          if (got != 10) fail_load("bad pass line");
          if (passes == MAX_PASSES) fail_load("too many passes");
          det_tag[passes]   = field[0][7:0];
          job_ctrl[passes]  = field[1][31:0];
          job_scale[passes] = field[2][31:0];
          job_cells[passes] = field[3][31:0];
          retry_tag[passes] = field[4][7:0];
          dec_tag[passes]   = field[5][7:0];
          pass_in[passes]   = int'(field[6]);
          pass_link[passes] = int'(field[7]);
          pass_mid[passes]  = int'(field[8]);
          pass_out[passes]  = int'(field[9]);
          passes++;
        end
        "det_status", "dec_status": begin
          got = $fscanf(fd, "%h", field[0]);
          if (got != 1) fail_load({"bad ", word, " line"});
          if (word == "det_status") begin
            if (det_status_count == MAX_PASSES) fail_load("too many detector statuses");
            det_status[det_status_count++] = field[0][31:0];
          end else begin
            if (dec_status_count == MAX_PASSES) fail_load("too many decoder statuses");
            dec_status[dec_status_count++] = field[0][31:0];
          end
        end
        "retry_status": begin
          got = $fscanf(fd, "%h %h %h %h", field[0], field[1], field[2], field[3]);
          if (got != 4) fail_load("bad retry_status line");
          if (retry_status_count == MAX_PASSES) fail_load("too many retry engine statuses");
          retry_status[retry_status_count] = field[0][31:0];
          retry_flips[retry_status_count] = field[1][31:0];
          retry_mag[retry_status_count] = field[2][31:0];
          retry_slot[retry_status_count] = field[3][31:0];
          retry_status_count++;
        end
        "in", "link", "mid", "out": begin
          got = $fscanf(fd, "%h %h %h", field[0], field[1], field[2]);
          if (got != 3) fail_load({"bad ", word, " beat"});
          if (word == "in") begin
            if (in_total == MAX_IN) fail_load("too many input beats");
            in_beat[in_total++] = {field[0][0], field[1][0], field[2]};
          end else if (word == "link") begin
            if (link_total == MAX_LINK) fail_load("too many link beats");
            link_beat[link_total++] = {field[0][0], field[1][0], field[2]};
          end else if (word == "mid") begin
            if (mid_total == MAX_MID) fail_load("too many retry engine output beats");
            mid_beat[mid_total++] = {field[0][0], field[1][0], field[2]};
          end else begin
            if (out_total == MAX_OUT) fail_load("too many output beats");
            out_beat[out_total++] = {field[0][0], field[1][0], field[2]};
          end
        end
        "sent": begin
          got = $fscanf(fd, "%h", field[0]);
          if (got != 1) fail_load("bad sent line");
          if (sent_total == MAX_SENT) fail_load("too many sent beats");
          sent_beat[sent_total++] = field[0];
        end
        "end":   seen_end = 1'b1;
        default: fail_load({"unknown item ", word});
      endcase
    end
    $fclose(fd);
    check_case();
  endtask

  // The case must add up, and must ask for the decoder's outcomes the test is about: every decoded
  // pass but the last fails, and the last decodes.
  task automatic check_case();
    int in_sum = 0;
    int link_sum = 0;
    int mid_sum = 0;
    int out_sum = 0;
    int decoded = 0;
    logic [31:0] word;
    if (passes == 0) fail_load("no pass");
    if (det_status_count != passes || retry_status_count != passes)
      fail_load("a pass without its detector or retry engine status");
    last_decoded = -1;
    for (int pass = 0; pass < passes; pass++) begin
      if (pass_in[pass] == 0 || pass_link[pass] == 0) fail_load("a pass without beats");
      if ((pass_mid[pass] == 0) != job_ctrl[pass][8])
        fail_load("NO_OUT and the engine's beats disagree");
      if (pass_out[pass] != 0 && pass_mid[pass] == 0) fail_load("a decoder job with no page");
      in_sum += pass_in[pass];
      link_sum += pass_link[pass];
      mid_sum += pass_mid[pass];
      out_sum += pass_out[pass];
      in_end[pass]   = in_sum;
      link_end[pass] = link_sum;
      mid_end[pass]  = mid_sum;
      out_end[pass]  = out_sum;
      if (pass_out[pass] != 0) begin
        last_decoded = pass;
        decoded++;
      end
    end
    if (in_sum != in_total || link_sum != link_total || mid_sum != mid_total || out_sum != out_total)
      fail_load("the passes' beat counts and the streams differ");
    if (decoded != dec_status_count) fail_load("decoder statuses and decoder jobs differ");
    if (last_decoded < 0) fail_load("no decoder job");
    if (sent_total != pass_out[last_decoded] - 1)
      fail_load("sent beats and the last job's data differ");
    if (through && mid_total != link_total) fail_load("a pass-through case with a NO_OUT pass");
    sent_start = out_end[last_decoded] - pass_out[last_decoded];
    for (int index = 0; index < dec_status_count; index++) begin
      word = dec_status[index];
      if ((index == dec_status_count - 1) != (word[DecConvergedBit] && word[21:16] == 0))
        fail_load($sformatf("decoder status %0d has the wrong outcome for its place", index));
    end
    page_w = 0;
    for (int i = 0; i < det_reg_count; i++) begin
      if (det_reg_addr[i] == DetShape) page_w = int'(det_reg_data[i][8:0]);
    end
    if (page_w == 0) fail_load("no SHAPE write");
    if (watchdog <= 0) fail_load("no watchdog limit");
  endtask

  task automatic report(input string what);
    errors++;
    if (reports < MAX_REPORTS)
      $display("MISMATCH seed %0d cycle %0d: %0s", seed, tb_pkg::cycle, what);
    reports++;
  endtask

  // Detector
  logic [11:0] det_paddr;
  logic det_psel;
  logic det_penable;
  logic det_pwrite;
  logic [31:0] det_pwdata;
  logic [3:0] det_pstrb;
  logic [2:0] det_pprot;
  logic det_pready;
  logic [31:0] det_prdata;
  logic det_pslverr;
  logic [63:0] det_s_tdata;
  logic det_s_tvalid;
  logic det_s_tready;
  logic det_s_tlast;
  logic det_s_tuser;
  logic det_irq;

  // Link from the detector into the retry engine
  logic [63:0] link_tdata;
  logic link_tvalid;
  logic link_tready;
  logic link_tlast;
  logic link_tuser;

  // Retry engine
  logic [11:0] retry_paddr;
  logic retry_psel;
  logic retry_penable;
  logic retry_pwrite;
  logic [31:0] retry_pwdata;
  logic [3:0] retry_pstrb;
  logic [2:0] retry_pprot;
  logic retry_pready;
  logic [31:0] retry_prdata;
  logic retry_pslverr;
  logic retry_irq;

  // Link from the retry engine into the decoder
  logic [63:0] mid_tdata;
  logic mid_tvalid;
  logic mid_tready;
  logic mid_tlast;
  logic mid_tuser;

  // Decoder
  logic [11:0] dec_paddr;
  logic dec_psel;
  logic dec_penable;
  logic dec_pwrite;
  logic [31:0] dec_pwdata;
  logic [3:0] dec_pstrb;
  logic [2:0] dec_pprot;
  logic dec_pready;
  logic [31:0] dec_prdata;
  logic dec_pslverr;
  logic [63:0] dec_m_tdata;
  logic dec_m_tvalid;
  logic dec_m_tready;
  logic dec_m_tlast;
  logic dec_m_tuser;
  logic dec_irq;

  tsr_det_top u_det (
      .clk(clk),
      .rst_n(rst_n),
      .s_apb_paddr(det_paddr),
      .s_apb_psel(det_psel),
      .s_apb_penable(det_penable),
      .s_apb_pwrite(det_pwrite),
      .s_apb_pwdata(det_pwdata),
      .s_apb_pstrb(det_pstrb),
      .s_apb_pprot(det_pprot),
      .s_apb_pready(det_pready),
      .s_apb_prdata(det_prdata),
      .s_apb_pslverr(det_pslverr),
      .s_axis_tdata(det_s_tdata),
      .s_axis_tvalid(det_s_tvalid),
      .s_axis_tready(det_s_tready),
      .s_axis_tlast(det_s_tlast),
      .s_axis_tuser(det_s_tuser),
      .m_axis_tdata(link_tdata),
      .m_axis_tvalid(link_tvalid),
      .m_axis_tready(link_tready),
      .m_axis_tlast(link_tlast),
      .m_axis_tuser(link_tuser),
      .irq(det_irq)
  );

  tsr_retry_top #(
      .SLOTS(SLOTS)
  ) u_retry (
      .clk(clk),
      .rst_n(rst_n),
      .s_apb_paddr(retry_paddr),
      .s_apb_psel(retry_psel),
      .s_apb_penable(retry_penable),
      .s_apb_pwrite(retry_pwrite),
      .s_apb_pwdata(retry_pwdata),
      .s_apb_pstrb(retry_pstrb),
      .s_apb_pprot(retry_pprot),
      .s_apb_pready(retry_pready),
      .s_apb_prdata(retry_prdata),
      .s_apb_pslverr(retry_pslverr),
      .s_axis_tdata(link_tdata),
      .s_axis_tvalid(link_tvalid),
      .s_axis_tready(link_tready),
      .s_axis_tlast(link_tlast),
      .s_axis_tuser(link_tuser),
      .m_axis_tdata(mid_tdata),
      .m_axis_tvalid(mid_tvalid),
      .m_axis_tready(mid_tready),
      .m_axis_tlast(mid_tlast),
      .m_axis_tuser(mid_tuser),
      .irq(retry_irq)
  );

  tsr_top #(
      .ENGINES(ENGINES)
  ) u_dec (
      .clk(clk),
      .rst_n(rst_n),
      .s_apb_paddr(dec_paddr),
      .s_apb_psel(dec_psel),
      .s_apb_penable(dec_penable),
      .s_apb_pwrite(dec_pwrite),
      .s_apb_pwdata(dec_pwdata),
      .s_apb_pstrb(dec_pstrb),
      .s_apb_pprot(dec_pprot),
      .s_apb_pready(dec_pready),
      .s_apb_prdata(dec_prdata),
      .s_apb_pslverr(dec_pslverr),
      .s_axis_tdata(mid_tdata),
      .s_axis_tvalid(mid_tvalid),
      .s_axis_tready(mid_tready),
      .s_axis_tlast(mid_tlast),
      .s_axis_tuser(mid_tuser),
      .m_axis_tdata(dec_m_tdata),
      .m_axis_tvalid(dec_m_tvalid),
      .m_axis_tready(dec_m_tready),
      .m_axis_tlast(dec_m_tlast),
      .m_axis_tuser(dec_m_tuser),
      .irq(dec_irq)
  );

  // Transfers on each bus are a cycle apart.
  tb_apb_master #(
      .NAME  ("detector"),
      .SPACED(1'b1)
  ) u_det_apb (
      .clk(clk),
      .paddr(det_paddr),
      .psel(det_psel),
      .penable(det_penable),
      .pwrite(det_pwrite),
      .pwdata(det_pwdata),
      .pstrb(det_pstrb),
      .pprot(det_pprot),
      .pready(det_pready),
      .prdata(det_prdata),
      .pslverr(det_pslverr)
  );

  tb_apb_master #(
      .NAME  ("retry engine"),
      .SPACED(1'b1)
  ) u_retry_apb (
      .clk(clk),
      .paddr(retry_paddr),
      .psel(retry_psel),
      .penable(retry_penable),
      .pwrite(retry_pwrite),
      .pwdata(retry_pwdata),
      .pstrb(retry_pstrb),
      .pprot(retry_pprot),
      .pready(retry_pready),
      .prdata(retry_prdata),
      .pslverr(retry_pslverr)
  );

  tb_apb_master #(
      .NAME  ("decoder"),
      .SPACED(1'b1)
  ) u_dec_apb (
      .clk(clk),
      .paddr(dec_paddr),
      .psel(dec_psel),
      .penable(dec_penable),
      .pwrite(dec_pwrite),
      .pwdata(dec_pwdata),
      .pstrb(dec_pstrb),
      .pprot(dec_pprot),
      .pready(dec_pready),
      .prdata(dec_prdata),
      .pslverr(dec_pslverr)
  );

  // Raw sample source with random stalls and random data between beats. It sends the pages of
  // the passes released so far.
  int source_rng;
  int sink_rng;
  int in_release = 0;
  int in_sent = 0;
  int in_stalls = 0;

  function automatic bit draw(inout int state, input int per_mille);
    int value;
    value = $random(state);
    draw  = (value & 32'h7FFF_FFFF) % 1000 < per_mille;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      det_s_tvalid <= 1'b0;
      det_s_tdata  <= 64'h0;
      det_s_tlast  <= 1'b0;
      det_s_tuser  <= 1'b0;
    end else begin
      if (det_s_tvalid && det_s_tready === 1'b1) in_sent++;
      if (det_s_tvalid && det_s_tready === 1'b0) in_stalls++;
      if (det_s_tready !== 1'b0 && det_s_tready !== 1'b1) report("detector s_axis_tready unknown");
      if (!(det_s_tvalid && det_s_tready !== 1'b1)) begin
        if (in_sent < in_release && !draw(source_rng, source_stall)) begin
          det_s_tvalid <= 1'b1;
          {det_s_tuser, det_s_tlast, det_s_tdata} <= in_beat[in_sent];
        end else begin
          det_s_tvalid <= 1'b0;
          det_s_tdata  <= {$random(source_rng), $random(source_rng)};
          det_s_tlast  <= 1'($random(source_rng));
          det_s_tuser  <= 1'($random(source_rng));
        end
      end
    end
  end

  // Position of a beat of a stream in its page: (pass, beat of the page)
  function automatic string place(input int index, input int stream_end[MAX_PASSES]);
    int start = 0;
    for (int pass = 0; pass < passes; pass++) begin
      if (index < stream_end[pass]) return $sformatf("pass %0d beat %0d", pass + 1, index - start);
      start = stream_end[pass];
    end
    return $sformatf("beat %0d past the last pass", index);
  endfunction

  function automatic string cell_of(input logic [63:0] expected, input logic [63:0] seen,
                                    input int beat);
    for (int lane = 0; lane < 12; lane++) begin
      if (expected[5*lane+:5] !== seen[5*lane+:5]) begin
        return $sformatf(
            ", first at lane %0d, cell (%0d, %0d): LLR %0d, seen %0d",
            lane,
            (12 * beat + lane) / page_w,
            (12 * beat + lane) % page_w,
            $signed(
                expected[5*lane+:5]
            ),
            $signed(
                seen[5*lane+:5]
            )
        );
      end
    end
    return "";
  endfunction

  function automatic int page_beat(input int index, input int stream_end[MAX_PASSES]);
    int start = 0;
    for (int pass = 0; pass < passes; pass++) begin
      if (index < stream_end[pass]) return index - start;
      start = stream_end[pass];
    end
    return index;
  endfunction

  // Detector output: every beat against the detector model, and held until taken
  int link_count = 0;
  bit link_held = 1'b0;
  int link_stalls = 0;
  logic [65:0] link_last_seen;
  logic [65:0] link_seen[MAX_LINK];

  always @(posedge clk) begin
    if (rst_n) begin
      if ($isunknown(link_tvalid)) report("detector m_axis_tvalid unknown");
      else if (link_tvalid && $isunknown(link_tready)) report("retry engine s_axis_tready unknown");
      if (link_held && (link_tvalid !== 1'b1 || {link_tuser, link_tlast, link_tdata} !== link_last_seen))
        report($sformatf("detector dropped or changed link beat %0d before it was taken", link_count
               ));
      if (link_tvalid === 1'b1 && link_tready === 1'b1) begin
        if (link_count >= link_total) begin
          report($sformatf(
                 "detector sent link beat %0d past the last page's %0d", link_count, link_total));
        end else begin
          link_seen[link_count] = {link_tuser, link_tlast, link_tdata};
          if ({link_tuser, link_tlast, link_tdata} !== link_beat[link_count]) begin
            report($sformatf(
                   "detector link beat %0d (%0s): expected tuser %b tlast %b data %h, seen tuser %b tlast %b data %h%0s",
                   link_count,
                   place(
                       link_count, link_end
                   ),
                   link_beat[link_count][65],
                   link_beat[link_count][64],
                   link_beat[link_count][63:0],
                   link_tuser,
                   link_tlast,
                   link_tdata,
                   cell_of(
                       link_beat[link_count][63:0], link_tdata, page_beat(link_count, link_end)
                   )
                   ));
          end
        end
        link_count++;
      end
      link_held = link_tvalid === 1'b1 && link_tready !== 1'b1;
      if (link_held) link_stalls++;
      link_last_seen = {link_tuser, link_tlast, link_tdata};
    end else begin
      link_held = 1'b0;
    end
  end

  // Retry engine output: every beat against the engine's model, and in a pass-through case
  // against the beat that entered the engine at the same place
  int mid_count = 0;
  bit mid_held = 1'b0;
  int mid_stalls = 0;
  logic [65:0] mid_last_seen;

  always @(posedge clk) begin
    if (rst_n) begin
      if ($isunknown(mid_tvalid)) report("retry engine m_axis_tvalid unknown");
      else if (mid_tvalid && $isunknown(mid_tready)) report("decoder s_axis_tready unknown");
      if (mid_held && (mid_tvalid !== 1'b1 || {mid_tuser, mid_tlast, mid_tdata} !== mid_last_seen))
        report($sformatf(
               "retry engine dropped or changed output beat %0d before it was taken", mid_count));
      if (mid_tvalid === 1'b1 && mid_tready === 1'b1) begin
        if (mid_count >= mid_total) begin
          report($sformatf(
                 "retry engine sent output beat %0d past the last page's %0d", mid_count, mid_total
                 ));
        end else begin
          if ({mid_tuser, mid_tlast, mid_tdata} !== mid_beat[mid_count]) begin
            report($sformatf(
                   "retry engine output beat %0d (%0s): expected tuser %b tlast %b data %h, seen tuser %b tlast %b data %h%0s",
                   mid_count,
                   place(
                       mid_count, mid_end
                   ),
                   mid_beat[mid_count][65],
                   mid_beat[mid_count][64],
                   mid_beat[mid_count][63:0],
                   mid_tuser,
                   mid_tlast,
                   mid_tdata,
                   cell_of(
                       mid_beat[mid_count][63:0], mid_tdata, page_beat(mid_count, mid_end)
                   )
                   ));
          end
          if (through && (mid_count >= link_count ||
                          {mid_tuser, mid_tlast, mid_tdata} !== link_seen[mid_count])) begin
            report($sformatf(
                   "retry engine output beat %0d is not its input beat: tuser %b tlast %b data %h in, tuser %b tlast %b data %h out",
                   mid_count,
                   link_seen[mid_count][65],
                   link_seen[mid_count][64],
                   link_seen[mid_count][63:0],
                   mid_tuser,
                   mid_tlast,
                   mid_tdata
                   ));
          end
        end
        mid_count++;
      end
      mid_held = mid_tvalid === 1'b1 && mid_tready !== 1'b1;
      if (mid_held) mid_stalls++;
      mid_last_seen = {mid_tuser, mid_tlast, mid_tdata};
    end else begin
      mid_held = 1'b0;
    end
  end

  // Decoder output sink with random stalls. The data beats of the last decoder job must also
  // carry the sent symbols.
  int out_count = 0;
  bit out_held = 1'b0;
  logic [65:0] out_last_seen;

  always @(posedge clk) begin
    if (!rst_n) begin
      dec_m_tready <= 1'b0;
      out_held = 1'b0;
    end else begin
      dec_m_tready <= !draw(sink_rng, sink_stall);
      if ($isunknown(dec_m_tvalid)) report("decoder m_axis_tvalid unknown");
      if (out_held && (dec_m_tvalid !== 1'b1 || {dec_m_tuser, dec_m_tlast, dec_m_tdata} !== out_last_seen))
        report($sformatf("decoder dropped or changed output beat %0d before it was taken", out_count
               ));
      if (dec_m_tvalid === 1'b1 && dec_m_tready) begin
        if (out_count >= out_total) begin
          report($sformatf(
                 "decoder sent output beat %0d past the last frame's %0d", out_count, out_total));
        end else if ({dec_m_tuser, dec_m_tlast, dec_m_tdata} !== out_beat[out_count]) begin
          report($sformatf(
                 "decoder output beat %0d (%0s): expected tuser %b tlast %b data %h, seen tuser %b tlast %b data %h",
                 out_count,
                 place(
                     out_count, out_end
                 ),
                 out_beat[out_count][65],
                 out_beat[out_count][64],
                 out_beat[out_count][63:0],
                 dec_m_tuser,
                 dec_m_tlast,
                 dec_m_tdata
                 ));
        end
        if (out_count >= sent_start && out_count < sent_start + sent_total &&
            dec_m_tdata !== sent_beat[out_count-sent_start])
          report($sformatf(
                 "decoder data beat %0d of the last job: sent symbols %h, decoded %h",
                 out_count - sent_start,
                 sent_beat[out_count-sent_start],
                 dec_m_tdata
                 ));
        out_count++;
      end
      out_held = dec_m_tvalid === 1'b1 && !dec_m_tready;
      out_last_seen = {dec_m_tuser, dec_m_tlast, dec_m_tdata};
    end
  end

  // Watchdog
  always @(posedge clk) begin
    if (tb_pkg::cycle > watchdog) begin
      $display(
          "ERROR: watchdog at cycle %0d: %0d of %0d input beats sent, %0d of %0d link beats, %0d of %0d retry engine output beats, %0d of %0d decoder output beats",
          tb_pkg::cycle, in_sent, in_total, link_count, link_total, mid_count, mid_total,
          out_count, out_total);
      $error("tb_det_chain FAILED: seed %0d, watchdog", seed);
      $finish;
    end
  end

  // Status of each block for one pass: irq, then STATUS, then an empty STATUS and irq low
  task automatic det_status_check(input int pass);
    wait (det_irq === 1'b1);
    if (link_count != link_end[pass])
      report($sformatf(
             "detector irq rose after %0d of %0d link beats of pass %0d",
             link_count,
             link_end[pass],
             pass + 1
             ));
    u_det_apb.check_read(DetStatus, det_status[pass], "STATUS");
    u_det_apb.check_read(DetStatus, 32'h0, "STATUS when empty");
    repeat (IRQ_FALL_CYCLES) @(posedge clk);
    if (det_irq !== 1'b0) report("detector irq still high after its status was read");
  endtask

  task automatic retry_status_check(input int pass);
    wait (retry_irq === 1'b1);
    if (link_count != link_end[pass])
      report($sformatf(
             "retry engine irq rose after %0d of %0d link beats of pass %0d",
             link_count,
             link_end[pass],
             pass + 1
             ));
    u_retry_apb.check_read(RetryStatus, retry_status[pass], "STATUS");
    u_retry_apb.check_read(RetryFlips, retry_flips[pass], "FLIPS");
    u_retry_apb.check_read(RetryMag, retry_mag[pass], "MAG");
    u_retry_apb.check_read(RetryStatus, 32'h0, "STATUS when empty");
    u_retry_apb.check_read(RetrySlot0 + 12'(4 * job_ctrl[pass][5:4]), retry_slot[pass], "SLOT");
    u_retry_apb.check_read(RetryLevel, 32'h0, "LEVEL after the status");
    repeat (IRQ_FALL_CYCLES) @(posedge clk);
    if (retry_irq !== 1'b0) report("retry engine irq still high after its status was read");
  endtask

  task automatic dec_status_check(input int pass, input int index);
    wait (dec_irq === 1'b1);
    if (out_count != out_end[pass])
      report($sformatf(
             "decoder irq rose after %0d of %0d output beats of pass %0d",
             out_count,
             out_end[pass],
             pass + 1
             ));
    u_dec_apb.check_read(DecStatus, dec_status[index], "STATUS");
    u_dec_apb.check_read(DecStatus, 32'h0, "STATUS when empty");
    repeat (IRQ_FALL_CYCLES) @(posedge clk);
    if (dec_irq !== 1'b0) report("decoder irq still high after its status was read");
  endtask

  task automatic submit_decoder(input int pass);
    u_dec_apb.check_write(DecSubmit, {24'h0, dec_tag[pass]}, "SUBMIT");
    u_dec_apb.check_read(DecLevel, 32'h1, "LEVEL after the submit");
  endtask

  task automatic submit_retry(input int pass);
    u_retry_apb.check_write(RetryJobCtrl, job_ctrl[pass], "JOB_CTRL");
    u_retry_apb.check_write(RetryJobScale, job_scale[pass], "JOB_SCALE");
    u_retry_apb.check_write(RetryJobCells, job_cells[pass], "JOB_CELLS");
    u_retry_apb.check_write(RetrySubmit, {24'h0, retry_tag[pass]}, "SUBMIT");
  endtask

  // One read pass as firmware runs it: the jobs of all three blocks, then the page, then every
  // status before the next pass
  task automatic read_pass(input int pass, input int dec_index);
    bit decode = pass_out[pass] != 0;
    submit_retry(pass);
    if (decode && decoder_delay == 0) submit_decoder(pass);
    u_det_apb.check_write(DetSubmit, {24'h0, det_tag[pass]}, "SUBMIT");
    u_det_apb.check_read(DetLevel, 32'h1, "LEVEL after the submit");
    if (det_irq !== 1'b0 || retry_irq !== 1'b0 || dec_irq !== 1'b0)
      report($sformatf("irq high before any status of pass %0d", pass + 1));

    in_release = in_end[pass];
    fork
      if (decode && decoder_delay != 0) begin
        wait (mid_tvalid === 1'b1);
        repeat (decoder_delay) @(posedge clk);
        if (out_count != out_end[pass] - pass_out[pass] || mid_count != mid_end[pass] - pass_mid[pass])
          report("decoder took a beat before its job was submitted");
        submit_decoder(pass);
      end
      det_status_check(pass);
      retry_status_check(pass);
      if (decode) dec_status_check(pass, dec_index);
    join
  endtask

  initial begin
    string file_name;
    int dec_index;
    if (!$value$plusargs("vectors=%s", file_name)) begin
      $error("tb_det_chain FAILED: no +vectors=FILE");
      $finish;
    end
    load(file_name);
    dec_index  = 0;
    source_rng = seed * 7919 + 1;
    sink_rng   = seed * 104729 + 2;
    void'($value$plusargs("watchdog=%d", watchdog));

    rst_n = 1'b0;
    repeat (8) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Identity and modes of the three blocks
    u_det_apb.check_read(DetId, DetIdValue, "ID");
    u_det_apb.check_read(DetVersion, DetVersionValue, "VERSION");
    u_retry_apb.check_read(RetryId, RetryIdValue, "ID");
    u_dec_apb.check_read(DecId, DecIdValue, "ID");
    for (int i = 0; i < det_reg_count; i++) begin
      u_det_apb.check_write(det_reg_addr[i], det_reg_data[i], "mode register");
      u_det_apb.check_read(det_reg_addr[i], det_reg_data[i], $sformatf(
                           "register %h read back", det_reg_addr[i]));
    end
    u_det_apb.check_write(DetIrqEnable, IrqStatusAvail, "IRQ_EN");
    u_retry_apb.check_write(RetryIrqEnable, IrqStatusAvail, "IRQ_EN");
    for (int i = 0; i < dec_reg_count; i++)
    u_dec_apb.check_write(dec_reg_addr[i], dec_reg_data[i], "mode register");
    u_dec_apb.check_write(DecIrqEnable, IrqStatusAvail, "IRQ_EN");

    // Passes
    for (int pass = 0; pass < passes; pass++) begin
      read_pass(pass, dec_index);
      if (pass_out[pass] != 0) dec_index++;
    end
    wait (out_count >= out_total && mid_count >= mid_total && link_count >= link_total &&
          in_sent >= in_total);
    repeat (DRAIN_CYCLES) @(posedge clk);

    u_det_apb.check_read(DetLevel, 32'h0, "LEVEL at the end");
    u_det_apb.check_read(DetIrqStatus, 32'h0, "IRQ_ST at the end");
    u_retry_apb.check_read(RetryLevel, 32'h0, "LEVEL at the end");
    u_retry_apb.check_read(RetryIrqStatus, 32'h0, "IRQ_ST at the end");
    u_dec_apb.check_read(DecLevel, 32'h0, "LEVEL at the end");
    u_dec_apb.check_read(DecIrqStatus, 32'h0, "IRQ_ST at the end");
    if (link_count != link_total)
      report($sformatf("%0d link beats, expected %0d", link_count, link_total));
    if (mid_count != mid_total)
      report($sformatf("%0d retry engine output beats, expected %0d", mid_count, mid_total));
    if (out_count != out_total)
      report($sformatf("%0d output beats, expected %0d", out_count, out_total));
    if (decoder_delay != 0 && (mid_stalls < decoder_delay / 2 || link_stalls < decoder_delay / 2))
      report($sformatf(
             "decoder's delay of %0d cycles held the retry engine back for %0d cycles and the detector for %0d",
             decoder_delay,
             mid_stalls,
             link_stalls
             ));

    errors += tb_pkg::error_count;
    if (errors == 0) begin
      $display(
          "tb_det_chain PASSED: seed %0d, %0d read %0s, %0d input beats, %0d link beats, %0d retry engine output beats and %0d decoder output beats checked in %0d cycles, input held back %0d cycles, link %0d, retry engine output %0d",
          seed, passes, passes == 1 ? "pass" : "passes", in_total, link_total, mid_total,
          out_total, tb_pkg::cycle, in_stalls, link_stalls, mid_stalls);
    end else begin
      $error("tb_det_chain FAILED: seed %0d, %0d errors", seed, errors);
    end
    $finish;
  end

endmodule
