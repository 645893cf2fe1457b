// Read of every register word, included in the body of a top-level testbench

// An address that answers with PSLVERR is not mapped and is skipped. A word
// with unknown bits holds state that was read before it was written, and it
// fails here with its address.
task automatic read_all_words(string when);
  logic [31:0] data;
  bit slverr;
  int unsigned mapped = 0;
  int unsigned unknown = 0;

  for (int address = 0; address < 4096; address += 4) begin
    apb.transfer(1'b0, 12'(address), 32'h0, 4'h0, data, slverr);
    if (slverr) continue;
    mapped++;
    if ($isunknown(data)) begin
      unknown++;
      fail($sformatf("%s: word 0x%03h reads 0b%b", when, address, data));
    end
  end

  $display("cycle %0d: %s, %0d words read, %0d with unknown bits", cycle, when, mapped, unknown);
  if (mapped == 0) fail($sformatf("%s: no register word answered", when));
endtask
