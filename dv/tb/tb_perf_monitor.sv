// Activity counters per decoded frame, bound into the top level
module tb_perf_monitor #(
    parameter int ENGINES = 4
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  decoding,
    input logic                  pop,
    input logic [           7:0] smp_ce,
    input logic [           7:0] dec_ce,
    input logic [           3:0] ext_rd_en,
    input logic [           3:0] wr_bank_en,
    input logic [   ENGINES-1:0] wr_valid,
    input logic [ENGINES*36-1:0] wr_ext,
    input logic [ ENGINES*6-1:0] wr_dec,
    input logic                  submit,
    input logic [          63:0] out_tdata,
    input logic                  out_tvalid,
    input logic                  out_tready,
    input logic                  out_tlast,
    input logic                  out_tuser
);

  logic [ENGINES-1:0] busy;

  for (genvar e = 0; e < ENGINES; e++) begin : g_busy
    assign busy[e] = g_engine[e].u_engine.busy;
  end

  int unsigned cycle = 0;
  int unsigned frames = 0;
  int unsigned pops = 0;
  logic        decoding_q = 1'b0;

  // current decode
  int unsigned frame_start = 0;
  int unsigned frame_active = 0;
  int unsigned frame_ce = 0;

  // whole run
  int unsigned total_active = 0;
  int unsigned total_ce = 0;

  // before the first job
  bit          idle_open = 1'b1;
  bit          idle_seen = 1'b0;
  int unsigned idle_cycles = 0;
  int unsigned idle_active = 0;
  int unsigned idle_ce = 0;
  int unsigned idle_toggles = 0;
  logic [ENGINES-1:0] busy_q;
  logic [ENGINES-1:0] wr_valid_q;
  logic [ENGINES*42-1:0] wr_data_q;

  int unsigned active_now;
  int unsigned ce_now;
  int unsigned toggles_now;

  always_comb begin
    active_now = $countones(busy);
    ce_now = $countones(smp_ce) + $countones(dec_ce) + $countones(ext_rd_en) + $countones(wr_bank_en);
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    busy_q <= busy;
    wr_valid_q <= wr_valid;
    wr_data_q <= {wr_ext, wr_dec};

    if (rst_n) begin
      total_active <= total_active + active_now;
      total_ce <= total_ce + ce_now;
      if (pop) pops <= pops + 1;

      // Idle window: from reset release up to the first SUBMIT write
      if (idle_open) begin
        if (submit) begin
          idle_open <= 1'b0;
          $display("perf: idle cycles %0d engine_active %0d sram_ce %0d toggles %0d", idle_cycles, idle_active,
                   idle_ce, idle_toggles);
        end else begin
          toggles_now = $countones(busy ^ busy_q) + $countones(wr_valid ^ wr_valid_q);
          if (idle_seen) toggles_now += $countones({wr_ext, wr_dec} ^ wr_data_q);
          idle_seen <= 1'b1;
          idle_cycles <= idle_cycles + 1;
          idle_active <= idle_active + active_now;
          idle_ce <= idle_ce + ce_now;
          idle_toggles <= idle_toggles + toggles_now;
        end
      end

      // Decodes
      decoding_q <= decoding;
      if (decoding && !decoding_q) begin
        frame_start <= cycle;
        frame_active <= active_now;
        frame_ce <= ce_now;
      end else if (decoding) begin
        frame_active <= frame_active + active_now;
        frame_ce <= frame_ce + ce_now;
      end
      if (!decoding && decoding_q) begin
        $display("perf: frame %0d cycles %0d engine_active %0d sram_ce %0d start %0d end %0d pops %0d", frames,
                 cycle - frame_start, frame_active, frame_ce, frame_start, cycle, pops);
        frames <= frames + 1;
      end
    end else begin
      decoding_q <= 1'b0;
    end
  end

  // Output capture for the accuracy runs, on request only
  int capture_fd = 0;

  initial begin
    string dir;
    if ($test$plusargs("capture_out") && $value$plusargs("case=%s", dir)) begin
      capture_fd = $fopen({dir, "/out_rtl.txt"}, "w");
      if (capture_fd == 0) $error("cannot open %s/out_rtl.txt", dir);
    end
  end

  always @(posedge clk) begin
    if (capture_fd != 0 && rst_n && out_tvalid && out_tready)
      $fdisplay(capture_fd, "%0d %0d %016h", out_tuser, out_tlast, out_tdata);
  end

  final begin
    if (capture_fd != 0) $fclose(capture_fd);
    $display("perf: total frames %0d cycles %0d engine_active %0d sram_ce %0d", frames, cycle, total_active, total_ce);
  end

endmodule

`ifndef TSR_GATE
bind tsr_top tb_perf_monitor #(
    .ENGINES(ENGINES)
) u_perf_monitor (
    .clk(clk),
    .rst_n(rst_n),
    .decoding(u_scheduler.decoding),
    .pop(u_scheduler.pop),
    .smp_ce(u_frame_store.smp_ce),
    .dec_ce(u_frame_store.dec_ce),
    .ext_rd_en(u_frame_store.ext_rd_en),
    .wr_bank_en(u_frame_store.wr_bank_en),
    .wr_valid(u_frame_store.eng_wr_valid),
    .wr_ext(u_frame_store.eng_wr_ext),
    .wr_dec(u_frame_store.eng_wr_dec),
    .submit(s_apb_psel && s_apb_penable && s_apb_pwrite && s_apb_paddr[11:2] == 10'h00A),
    .out_tdata(m_axis_tdata),
    .out_tvalid(m_axis_tvalid),
    .out_tready(m_axis_tready),
    .out_tlast(m_axis_tlast),
    .out_tuser(m_axis_tuser)
);
`endif
