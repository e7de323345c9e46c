// Read channel model: sends the case's beats with random stalls
module tb_det_source (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               start,
    input  int unsigned        seed,
    input  int unsigned        stall_per_mille,
    output logic        [63:0] m_tdata,
    output logic               m_tvalid,
    input  logic               m_tready,
    output logic               m_tlast,
    output logic               m_tuser,
    output logic               done
);
  import tb_pkg::*;
  import tb_det_pkg::*;

  localparam int OpBeat = 0;
  localparam int OpDelay = 1;
  localparam int OpGate = 2;
  localparam int OpPhase = 3;
  localparam int OpCarry = 4;

  typedef struct {
    int          op;
    int unsigned value;
    logic [65:0] beat;
  } item_t;

  item_t items[$];
  tb_rng rng;

  // A beat offered before a block reset and held through it, as a channel that is
  // not reset does
  bit carrying = 1'b0;
  int carry_next = 0;
  int unsigned carried = 0;

  // Stimulus file: "p N" phase start, "g N" wait for gate N, "d N" idle cycles, "b U L DATA" a beat,
  // "c N" offer the first beat of phase N now and hold it through the reset that starts phase N
  task automatic load(input string dir);
    int fd;
    string op;
    int unsigned user;
    int unsigned last;
    logic [63:0] data;
    item_t item;
    int code;

    fd = $fopen({dir, "/source.txt"}, "r");
    if (fd == 0) begin
      fail({"cannot open ", dir, "/source.txt"});
      return;
    end
    while (!$feof(
        fd
    )) begin
      code = $fscanf(fd, "%s", op);
      if (code != 1) break;
      if (op == "b") begin
        code = $fscanf(fd, "%d %d %h\n", user, last, data);
        if (code != 3) begin
          fail("source.txt: bad beat line");
          break;
        end
        item.op = OpBeat;
        item.value = 0;
        item.beat = {user[0], last[0], data};
      end else begin
        code = $fscanf(fd, "%d\n", item.value);
        if (code != 1) begin
          fail({"source.txt: bad line ", op});
          break;
        end
        item.beat = '0;
        case (op)
          "d": item.op = OpDelay;
          "g": item.op = OpGate;
          "p": item.op = OpPhase;
          "c": item.op = OpCarry;
          default: begin
            fail({"source.txt: unknown line ", op});
            break;
          end
        endcase
      end
      items.push_back(item);
    end
    $fclose(fd);
  endtask

  // Skip to the first item of a phase, as the channel is cut off with the block's reset
  function automatic int find_phase(int unsigned ph, int from);
    for (int i = from; i < items.size(); i++)
    if (items[i].op == OpPhase && items[i].value == ph) return i;
    return items.size();
  endfunction

  initial begin
    int index;
    int unsigned my_phase;

    m_tvalid = 1'b0;
    m_tdata = '0;
    m_tlast = 1'b0;
    m_tuser = 1'b0;
    done = 1'b0;
    wait (start);
    rng = new(seed, 1);
    index = 0;
    my_phase = 0;
    forever begin
      @(posedge clk);
      if (tb_det_pkg::phase != my_phase) begin
        my_phase = tb_det_pkg::phase;
        if (carrying) begin
          carrying = 1'b0;
          if (!m_tvalid) fail("the read channel lost the beat it was to hold through the reset");
          else begin
            carried++;
            index = carry_next;
            note($sformatf("read channel holds its first beat of phase %0d through the reset", my_phase));
          end
          continue;
        end
        m_tvalid <= 1'b0;
        index = find_phase(my_phase, index);
        continue;
      end
      if (m_tvalid && !m_tready) continue;
      if (m_tvalid) begin
        tb_det_pkg::in_beats++;
        if (carrying) begin
          fail($sformatf("the beat meant to wait through a reset was taken at cycle %0d in phase %0d", tb_pkg::cycle,
                         my_phase));
          carrying = 1'b0;
        end
      end
      m_tvalid <= 1'b0;

      // Next item
      while (index < items.size() && items[index].op == OpPhase && items[index].value == my_phase)
      index++;
      if (index >= items.size()) break;
      if (items[index].op == OpPhase) begin
        // Later phases start only with the reset that begins them
        wait (tb_det_pkg::phase != my_phase);
        continue;
      end
      if (items[index].op == OpGate) begin
        if (tb_det_pkg::gate >= items[index].value) index++;
        continue;
      end
      if (items[index].op == OpCarry) begin
        carry_next = find_phase(items[index].value, index) + 1;
        if (carry_next >= items.size() || items[carry_next].op != OpBeat || !items[carry_next].beat[65]) begin
          fail($sformatf("source.txt: phase %0d does not begin with a first beat to carry", items[index].value));
          index++;
          continue;
        end
        {m_tuser, m_tlast, m_tdata} <= items[carry_next].beat;
        m_tvalid <= 1'b1;
        carry_next++;
        carrying = 1'b1;
        index++;
        continue;
      end
      if (items[index].op == OpDelay) begin
        if (items[index].value > 0) items[index].value--;
        else index++;
        continue;
      end
      if (rng.chance(stall_per_mille)) continue;
      {m_tuser, m_tlast, m_tdata} <= items[index].beat;
      m_tvalid <= 1'b1;
      index++;
    end
    done = 1'b1;
  end

endmodule
