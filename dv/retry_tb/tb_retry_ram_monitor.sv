// Buffer accesses from the macro pins: three macros a buffer, one read and one write a cycle
module tb_retry_ram_monitor #(
    parameter int SLOTS = 2
) (
    input logic clk,
    input logic rst_n,
    input logic start
);
  import tb_pkg::*;
  import tb_retry_pkg::*;

  localparam int MacrosPerBuffer = 3;

  int buffer_of_wrapper[int];
  int macros_of_buffer[$];
  int unsigned buffers = 0;

  // Group the macros by wrapper once every probe has registered
  function automatic void map_macros();
    int wrapper;
    foreach (macro_scope[m]) begin
      wrapper = wrapper_of(macro_scope[m]);
      macro_wrapper[m] = wrapper;
      if (wrapper < 0) begin
        fail({"fakeram7_2048x39 outside a RAM wrapper: ", macro_scope[m]});
        continue;
      end
      if (!buffer_of_wrapper.exists(wrapper)) begin
        buffer_of_wrapper[wrapper] = buffers;
        macros_of_buffer.push_back(0);
        buffers++;
      end
      macros_of_buffer[buffer_of_wrapper[wrapper]]++;
    end
    if (buffers != SLOTS + 1)
      fail($sformatf("%0d buffers of fakeram7_2048x39 found, expected %0d", buffers, SLOTS + 1));
    foreach (macros_of_buffer[b]) begin
      if (macros_of_buffer[b] != MacrosPerBuffer)
        fail($sformatf(
             "buffer %0d has %0d macros, expected %0d", b, macros_of_buffer[b], MacrosPerBuffer));
    end
    note($sformatf("RAM probe: %0d macros in %0d buffers", macro_scope.size(), buffers));
  endfunction

  initial begin
    wait (start);
    @(negedge clk);
    map_macros();
  end

  // rst_n as the macros saw it at the rising edge
  logic edge_rst_n = 1'b0;

  always @(posedge clk) edge_rst_n = rst_n;

  // Each buffer is enabled on all of its macros or none, with one address and one direction.
  // Pins in reset are not judged, because the block's registers are not yet reset in its first
  // cycle.
  always @(negedge clk) begin
    int enabled[int];
    int writing[int];
    logic [10:0] address[int];
    int reads;
    int writes;
    int buffer;

    enabled.delete();
    writing.delete();
    address.delete();
    if (start && buffers > 0 && edge_rst_n) begin
      foreach (macro_ce[m]) begin
        if (macro_wrapper[m] < 0) continue;
        buffer = buffer_of_wrapper[macro_wrapper[m]];
        if (($isunknown(macro_ce[m]) || (macro_ce[m] && $isunknown({macro_we[m], macro_addr[m]}))))
          fail({"X on the pins of macro ", macro_scope[m]});
        if (macro_ce[m] !== 1'b1) continue;
        if (!enabled.exists(buffer)) begin
          enabled[buffer] = 0;
          writing[buffer] = 0;
          address[buffer] = macro_addr[m];
        end
        enabled[buffer]++;
        if (macro_we[m] === 1'b1) writing[buffer]++;
        if (macro_addr[m] !== address[buffer])
          fail($sformatf("buffer %0d: its macros are enabled at different addresses", buffer));
      end
      reads  = 0;
      writes = 0;
      foreach (enabled[b]) begin
        if (enabled[b] != macros_of_buffer[b])
          fail($sformatf(
               "buffer %0d: %0d of its %0d macros enabled", b, enabled[b], macros_of_buffer[b]));
        if (writing[b] != 0 && writing[b] != enabled[b])
          fail($sformatf("buffer %0d: its macros are enabled for both read and write", b));
        if (writing[b] != 0) writes++;
        else reads++;
      end
      if (reads > 1) fail($sformatf("%0d buffers read in one cycle", reads));
      if (writes > 1) fail($sformatf("%0d buffers written in one cycle", writes));
      buffer_reads += reads;
      buffer_writes += writes;
    end
  end

endmodule
