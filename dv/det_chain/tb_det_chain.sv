// Chained test: read detector into decoder on one encoded page

module tb_det_chain;

  localparam int ENGINES = 4;
  localparam int MAX_REGS = 32;
  localparam int MAX_IN = 4096;
  localparam int MAX_LINK = 4096;
  localparam int MAX_OUT = 1024;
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

  // Decoder registers
  localparam logic [11:0] DecId = 12'h000;
  localparam logic [11:0] DecSubmit = 12'h028;
  localparam logic [11:0] DecStatus = 12'h030;
  localparam logic [11:0] DecLevel = 12'h034;
  localparam logic [11:0] DecIrqStatus = 12'h038;
  localparam logic [11:0] DecIrqEnable = 12'h03C;
  localparam logic [31:0] DecIdValue = 32'h5453_5231;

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
  int det_reg_count = 0;
  int dec_reg_count = 0;
  logic [11:0] det_reg_addr[MAX_REGS];
  logic [31:0] det_reg_data[MAX_REGS];
  logic [11:0] dec_reg_addr[MAX_REGS];
  logic [31:0] dec_reg_data[MAX_REGS];
  logic [7:0] det_tag;
  logic [7:0] dec_tag;
  int in_total = 0;
  int link_total = 0;
  int out_total = 0;
  logic [65:0] in_beat[MAX_IN];
  logic [65:0] link_beat[MAX_LINK];
  logic [65:0] out_beat[MAX_OUT];
  logic [31:0] det_status;
  logic [31:0] dec_status;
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
    logic [63:0] field[5];
    bit seen_end = 1'b0;
    fd = $fopen(file_name, "r");
    if (fd == 0) fail_load({"cannot open ", file_name});
    while (!seen_end) begin
      got = $fscanf(fd, "%s", word);
      if (got != 1) fail_load("ends without its end line");
      case (word)
        "config": begin
          got = $fscanf(fd, "%h %h %h %h %h", field[0], field[1], field[2], field[3], field[4]);
          if (got != 5) fail_load("bad config line");
          seed = int'(field[0]);
          source_stall = int'(field[1]);
          sink_stall = int'(field[2]);
          watchdog = int'(field[3]);
          decoder_delay = int'(field[4]);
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
        "det_tag", "dec_tag", "det_status", "dec_status": begin
          got = $fscanf(fd, "%h", field[0]);
          if (got != 1) fail_load({"bad ", word, " line"});
          if (word == "det_tag") det_tag = field[0][7:0];
          else if (word == "dec_tag") dec_tag = field[0][7:0];
          else if (word == "det_status") det_status = field[0][31:0];
          else dec_status = field[0][31:0];
        end
        "in", "link", "out": begin
          got = $fscanf(fd, "%h %h %h", field[0], field[1], field[2]);
          if (got != 3) fail_load({"bad ", word, " beat"});
          if (word == "in") begin
            if (in_total == MAX_IN) fail_load("too many input beats");
            in_beat[in_total] = {field[0][0], field[1][0], field[2]};
            in_total++;
          end else if (word == "link") begin
            if (link_total == MAX_LINK) fail_load("too many link beats");
            link_beat[link_total] = {field[0][0], field[1][0], field[2]};
            link_total++;
          end else begin
            if (out_total == MAX_OUT) fail_load("too many output beats");
            out_beat[out_total] = {field[0][0], field[1][0], field[2]};
            out_total++;
          end
        end
        "end":   seen_end = 1'b1;
        default: fail_load({"unknown item ", word});
      endcase
    end
    $fclose(fd);
    if (in_total == 0 || link_total == 0 || out_total == 0) fail_load("a stream has no beats");
    page_w = 0;
    for (int i = 0; i < det_reg_count; i++) begin
      if (det_reg_addr[i] == DetShape) page_w = int'(det_reg_data[i][8:0]);
    end
    if (page_w == 0) fail_load("no SHAPE write");
    if (watchdog <= 0) fail_load("no watchdog limit");
  endtask

  task automatic report(input string what);
    errors++;
    if (reports < MAX_REPORTS) $display("MISMATCH seed %0d cycle %0d: %0s", seed, tb_pkg::cycle, what);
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

  // Link between the blocks
  logic [63:0] link_tdata;
  logic link_tvalid;
  logic link_tready;
  logic link_tlast;
  logic link_tuser;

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
      .s_axis_tdata(link_tdata),
      .s_axis_tvalid(link_tvalid),
      .s_axis_tready(link_tready),
      .s_axis_tlast(link_tlast),
      .s_axis_tuser(link_tuser),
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

  // Raw sample source with random stalls and random data between beats
  int source_rng;
  int sink_rng;
  bit source_go = 1'b0;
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
        if (source_go && in_sent < in_total && !draw(source_rng, source_stall)) begin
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

  // Link: every beat against the detector model, and held until taken
  int link_count = 0;
  bit link_held = 1'b0;
  int link_stalls = 0;
  logic [65:0] link_last_seen;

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

  always @(posedge clk) begin
    if (rst_n) begin
      if ($isunknown(link_tvalid)) report("detector m_axis_tvalid unknown");
      else if (link_tvalid && $isunknown(link_tready)) report("decoder s_axis_tready unknown");
      if (link_held && (link_tvalid !== 1'b1 || {link_tuser, link_tlast, link_tdata} !== link_last_seen))
        report($sformatf("detector dropped or changed link beat %0d before it was taken", link_count
               ));
      if (link_tvalid === 1'b1 && link_tready === 1'b1) begin
        if (link_count >= link_total) begin
          report($sformatf("detector sent link beat %0d past the page's %0d", link_count, link_total
                 ));
        end else if ({link_tuser, link_tlast, link_tdata} !== link_beat[link_count]) begin
          report($sformatf(
                 "detector link beat %0d: expected tuser %b tlast %b data %h, seen tuser %b tlast %b data %h%0s",
                 link_count,
                 link_beat[link_count][65],
                 link_beat[link_count][64],
                 link_beat[link_count][63:0],
                 link_tuser,
                 link_tlast,
                 link_tdata,
                 cell_of(
                     link_beat[link_count][63:0], link_tdata, link_count
                 )
                 ));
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

  // Decoder output sink with random stalls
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
          report($sformatf("decoder sent output beat %0d past the frame's %0d", out_count, out_total
                 ));
        end else if ({dec_m_tuser, dec_m_tlast, dec_m_tdata} !== out_beat[out_count]) begin
          report($sformatf(
                 "decoder output beat %0d: expected tuser %b tlast %b data %h, seen tuser %b tlast %b data %h",
                 out_count,
                 out_beat[out_count][65],
                 out_beat[out_count][64],
                 out_beat[out_count][63:0],
                 dec_m_tuser,
                 dec_m_tlast,
                 dec_m_tdata
                 ));
        end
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
          "ERROR: watchdog at cycle %0d: %0d of %0d input beats sent, %0d of %0d link beats, %0d of %0d output beats",
          tb_pkg::cycle, in_sent, in_total, link_count, link_total, out_count, out_total);
      $error("tb_det_chain FAILED: seed %0d, watchdog", seed);
      $finish;
    end
  end

  // Status of one block: irq, then STATUS, then an empty STATUS and irq low
  task automatic det_status_check();
    wait (det_irq === 1'b1);
    if (link_count != link_total)
      report($sformatf("detector irq rose after %0d of %0d link beats", link_count, link_total));
    u_det_apb.check_read(DetStatus, det_status, "STATUS");
    u_det_apb.check_read(DetStatus, 32'h0, "STATUS when empty");
    repeat (IRQ_FALL_CYCLES) @(posedge clk);
    if (det_irq !== 1'b0) report("detector irq still high after its status was read");
  endtask

  task automatic dec_status_check();
    wait (dec_irq === 1'b1);
    if (out_count != out_total)
      report($sformatf("decoder irq rose after %0d of %0d output beats", out_count, out_total));
    u_dec_apb.check_read(DecStatus, dec_status, "STATUS");
    u_dec_apb.check_read(DecStatus, 32'h0, "STATUS when empty");
    repeat (IRQ_FALL_CYCLES) @(posedge clk);
    if (dec_irq !== 1'b0) report("decoder irq still high after its status was read");
  endtask

  task automatic program_decoder();
    for (int i = 0; i < dec_reg_count; i++)
      u_dec_apb.check_write(dec_reg_addr[i], dec_reg_data[i], "mode register");
    u_dec_apb.check_write(DecIrqEnable, IrqStatusAvail, "IRQ_EN");
    u_dec_apb.check_write(DecSubmit, {24'h0, dec_tag}, "SUBMIT");
    u_dec_apb.check_read(DecLevel, 32'h1, "LEVEL after the submit");
  endtask

  initial begin
    string file_name;
    if (!$value$plusargs("vectors=%s", file_name)) begin
      $error("tb_det_chain FAILED: no +vectors=FILE");
      $finish;
    end
    load(file_name);
    source_rng = seed * 7919 + 1;
    sink_rng   = seed * 104729 + 2;
    void'($value$plusargs("watchdog=%d", watchdog));

    rst_n = 1'b0;
    repeat (8) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Identity and programming of both blocks
    u_det_apb.check_read(DetId, DetIdValue, "ID");
    u_det_apb.check_read(DetVersion, DetVersionValue, "VERSION");
    u_dec_apb.check_read(DecId, DecIdValue, "ID");
    if (decoder_delay == 0) program_decoder();
    for (int i = 0; i < det_reg_count; i++) begin
      u_det_apb.check_write(det_reg_addr[i], det_reg_data[i], "mode register");
      u_det_apb.check_read(det_reg_addr[i], det_reg_data[i], $sformatf(
                       "register %h read back", det_reg_addr[i]));
    end
    u_det_apb.check_write(DetIrqEnable, IrqStatusAvail, "IRQ_EN");
    u_det_apb.check_write(DetSubmit, {24'h0, det_tag}, "SUBMIT");
    u_det_apb.check_read(DetLevel, 32'h1, "LEVEL after the submit");
    if (det_irq !== 1'b0 || dec_irq !== 1'b0) report("irq high before any status");

    // Stream the page and collect both statuses
    source_go = 1'b1;
    fork
      if (decoder_delay != 0) begin
        wait (link_tvalid === 1'b1);
        repeat (decoder_delay) @(posedge clk);
        if (link_count != 0) report("decoder took a link beat before its job was submitted");
        program_decoder();
      end
      det_status_check();
      dec_status_check();
    join
    wait (out_count >= out_total && link_count >= link_total && in_sent >= in_total);
    repeat (DRAIN_CYCLES) @(posedge clk);

    u_det_apb.check_read(DetLevel, 32'h0, "LEVEL at the end");
    u_det_apb.check_read(DetIrqStatus, 32'h0, "IRQ_ST at the end");
    u_dec_apb.check_read(DecLevel, 32'h0, "LEVEL at the end");
    u_dec_apb.check_read(DecIrqStatus, 32'h0, "IRQ_ST at the end");
    if (link_count != link_total)
      report($sformatf("%0d link beats, expected %0d", link_count, link_total));
    if (out_count != out_total)
      report($sformatf("%0d output beats, expected %0d", out_count, out_total));
    if (decoder_delay != 0 && link_stalls < decoder_delay / 2)
      report($sformatf("link held back for only %0d cycles", link_stalls));

    errors += tb_pkg::error_count;
    if (errors == 0) begin
      $display(
          "tb_det_chain PASSED: seed %0d, %0d input beats, %0d link beats and %0d output beats checked in %0d cycles, input held back %0d cycles, link %0d",
          seed, in_total, link_total, out_total, tb_pkg::cycle, in_stalls, link_stalls);
    end else begin
      $error("tb_det_chain FAILED: seed %0d, %0d errors", seed, errors);
    end
    $finish;
  end

endmodule
