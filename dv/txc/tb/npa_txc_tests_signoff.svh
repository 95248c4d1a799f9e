// LAW MEMORY READ-BACK
// Two laws written in one stream across the law boundary and read back in one stream. The
// expected words are the ones written, with bit 31 read as 0.
task t_txc_law_readback();
  int unsigned written[$];
  int unsigned word;
  int first;

  bring_up();
  first = nlaw / 2 - 1;
  wr(RegLawAddr, first << 8);
  for (int n = 0; n < 2 * nch; n++) begin
    word = law_word($urandom_range(16 * 60), int'($urandom_range(2046)) - 1023, $urandom_range(nwave - 1));
    written.push_back(word & 32'h7FFF_FFFF);
    wr(RegLawData, word);
  end

  wr(RegLawAddr, first << 8);
  foreach (written[n]) rd_expect(RegLawData, written[n]);
  rd_expect(RegLawAddr, ((first + 2) % nlaw) << 8);

  // Every second entry of the second law again, each after its own address write
  for (int e = 0; e < nch; e += 2) begin
    wr(RegLawAddr, ((first + 1) << 8) | e);
    rd_expect(RegLawData, written[nch + e]);
  end
  check_registers();
endtask
