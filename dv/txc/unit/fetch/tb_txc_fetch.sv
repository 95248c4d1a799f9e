// Unit testbench of the law fetch and the law memory against the entries written to it.
module tb_txc_fetch
  import npa_txc_pkg::*;
#(
    parameter int unsigned NCH   = 64,
    parameter int unsigned NWAVE = 8,
    parameter int unsigned NLAW  = 256
);

  localparam int unsigned Groups = NCH / 4;
  localparam int unsigned GroupW = $clog2(Groups);
  localparam int unsigned LawW = $clog2(NLAW);
  localparam int unsigned BankLaws = NLAW / 2;
  localparam int unsigned AddrW = $clog2(BankLaws * Groups);
  localparam int DoneAt = Groups + 5;  // start to done_o, cycles
  localparam int MaxCycles = 2_000_000;
  localparam int ReportLimit = 20;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_ni = 1'b1;

  always #5 clk = ~clk;

  // DUT
  logic                        start;
  logic           [  LawW-1:0] entry_law;
  logic           [       3:0] entry_select;
  logic           [       1:0] bank_allow;
  txc_desc_t      [ NWAVE-1:0] desc;
  logic                        busy;
  logic                        done;
  logic                        skip;
  logic                        fetch_req;
  logic                        fetch_bank;
  logic           [ AddrW-1:0] fetch_addr;
  logic                        fetch_rvalid;
  txc_law_entry_t [       3:0] fetch_rdata;
  logic                        load_valid;
  logic           [GroupW-1:0] load_group;
  txc_load_t      [       3:0] load;
  logic                        reg_req;
  logic                        reg_we;
  logic                        reg_bank;
  logic           [ AddrW-1:0] reg_addr;
  txc_law_entry_t [       3:0] reg_wdata;
  logic                        reg_gnt;
  logic                        reg_rvalid;
  txc_law_entry_t [       3:0] reg_rdata;

  npa_txc_fetch #(
      .NCH  (NCH),
      .NWAVE(NWAVE),
      .NLAW (NLAW)
  ) u_fetch (
      .clk_i         (clk),
      .rst_ni        (rst_ni),
      .start_i       (start),
      .entry_law_i   (entry_law),
      .entry_select_i(entry_select),
      .bank_allow_i  (bank_allow),
      .desc_i        (desc),
      .busy_o        (busy),
      .done_o        (done),
      .skip_o        (skip),
      .fetch_req_o   (fetch_req),
      .fetch_bank_o  (fetch_bank),
      .fetch_addr_o  (fetch_addr),
      .fetch_rvalid_i(fetch_rvalid),
      .fetch_rdata_i (fetch_rdata),
      .load_valid_o  (load_valid),
      .load_group_o  (load_group),
      .load_o        (load)
  );

  npa_txc_lawmem #(
      .NCH (NCH),
      .NLAW(NLAW)
  ) u_lawmem (
      .clk_i         (clk),
      .rst_ni        (rst_ni),
      .fetch_req_i   (fetch_req),
      .fetch_bank_i  (fetch_bank),
      .fetch_addr_i  (fetch_addr),
      .fetch_rvalid_o(fetch_rvalid),
      .fetch_rdata_o (fetch_rdata),
      .reg_req_i     (reg_req),
      .reg_we_i      (reg_we),
      .reg_bank_i    (reg_bank),
      .reg_addr_i    (reg_addr),
      .reg_wdata_i   (reg_wdata),
      .reg_gnt_o     (reg_gnt),
      .reg_rvalid_o  (reg_rvalid),
      .reg_rdata_o   (reg_rdata)
  );

  // REFERENCE
  txc_law_entry_t laws            [NLAW][NCH];
  int             errors = 0;
  int             cyc = 0;
  int             fetches = 0;
  int             skips = 0;
  int             reg_reads = 0;
  int             reg_refused = 0;

  always @(posedge clk) cyc++;

  task automatic report(string what);
    errors++;
    if (errors <= ReportLimit) $error("cycle %0d: %s", cyc, what);
  endtask

  function automatic txc_law_entry_t random_entry();
    txc_law_entry_t entry;
    entry.wave   = TxcWaveIdxW'($urandom());
    entry.weight = TxcWeightW'($urandom_range(0, 2046) - 1023);
    entry.delay  = TxcDelayW'($urandom());
    return entry;
  endfunction

  function automatic int row_of(int law_in_bank, int group);
    return law_in_bank * Groups + group;
  endfunction

  task automatic step();
    @(negedge clk);
    start   = 1'b0;
    reg_req = 1'b0;
    reg_we  = 1'b0;
  endtask

  // Writes one row while no fetch runs, so the request is granted at once.
  task automatic write_row(int law, int group);
    for (int slot = 0; slot < 4; slot++) begin
      laws[law][group*4+slot] = random_entry();
      reg_wdata[slot] = laws[law][group*4+slot];
    end
    reg_req  = 1'b1;
    reg_we   = 1'b1;
    reg_bank = 1'(law / BankLaws);
    reg_addr = AddrW'(row_of(law % BankLaws, group));
    #1;
    if (!reg_gnt) report("register write refused while no fetch runs");
    step();
  endtask

  // REGISTER READS
  // A read of a random row of either bank, in parallel with the fetch. The read that loses the
  // arbitration is dropped and counted. Expected data are the entries as written.
  logic read_pending = 1'b0;
  int   read_law;
  int   read_group;

  task automatic try_read();
    read_law   = $urandom_range(0, NLAW - 1);
    read_group = $urandom_range(0, Groups - 1);
    reg_req    = 1'b1;
    reg_we     = 1'b0;
    reg_bank   = 1'(read_law / BankLaws);
    reg_addr   = AddrW'(row_of(read_law % BankLaws, read_group));
    #1;
    if (reg_gnt !== !(fetch_req && fetch_bank == reg_bank)) begin
      report("register grant does not follow the fetch");
    end
    read_pending = reg_gnt;
    if (!reg_gnt) reg_refused++;
  endtask

  always @(posedge clk) begin
    #2;
    if (read_pending) begin
      read_pending <= 1'b0;
      if (!reg_rvalid) report("register read without reg_rvalid_o one cycle later");
      for (int slot = 0; slot < 4; slot++) begin
        if (reg_rdata[slot] !== laws[read_law][read_group*4+slot]) begin
          report($sformatf(
                 "register read law %0d group %0d slot %0d: expected %h seen %h",
                 read_law,
                 read_group,
                 slot,
                 laws[read_law][read_group*4+slot],
                 reg_rdata[slot]
                 ));
        end
      end
      reg_reads++;
    end else if (rst_ni && reg_rvalid) begin
      report("reg_rvalid_o without a granted read");
    end
  end

  // ONE FETCH
  task automatic fetch_entry(int law, int select, logic [1:0] allow);
    int started;
    bit allowed;
    bit seen[Groups];
    int loads;
    allowed = allow[law/BankLaws];
    for (int wave = 0; wave < NWAVE; wave++) begin
      desc[wave].start_row = TxcRowW'($urandom());
      desc[wave].length    = TxcLenW'($urandom());
    end
    start        = 1'b1;
    entry_law    = LawW'(law);
    entry_select = 4'(select);
    bank_allow   = allow;
    started      = cyc;
    foreach (seen[g]) seen[g] = 1'b0;
    loads = 0;
    step();
    // the inputs of the entry are taken in the start cycle
    entry_law    = LawW'($urandom());
    entry_select = 4'($urandom());
    bank_allow   = 2'($urandom());
    for (int offset = 1; offset <= DoneAt + 2; offset++) begin
      if ($urandom_range(0, 1) == 0) try_read();
      #1;
      if (busy !== (allowed ? offset <= DoneAt : offset == 1)) begin
        report($sformatf("busy %0d at start + %0d", busy, offset));
      end
      if (done !== (allowed && offset == DoneAt)) begin
        report($sformatf("done %0d at start + %0d", done, offset));
      end
      if (skip !== (!allowed && offset == 1)) begin
        report($sformatf("skip %0d at start + %0d", skip, offset));
      end
      if (load_valid) begin
        if (!allowed) report("load after a skip");
        if (seen[load_group]) report($sformatf("group %0d loaded twice", load_group));
        seen[load_group] = 1'b1;
        loads++;
        if (offset > DoneAt - 2) report("load later than two cycles before done");
        for (int slot = 0; slot < 4; slot++) begin
          txc_law_entry_t entry;
          txc_load_t      expected;
          int             wave;
          entry = laws[law][int'(load_group)*4+slot];
          wave = (int'(entry.wave) ^ select) % NWAVE;
          expected.delay = entry.delay;
          expected.weight = entry.weight;
          expected.desc = desc[wave];
          if (load[slot] !== expected) begin
            report($sformatf(
                   "law %0d group %0d slot %0d: expected %h seen %h",
                   law,
                   load_group,
                   slot,
                   expected,
                   load[slot]
                   ));
          end
        end
      end
      step();
    end
    if (allowed && loads != Groups) report($sformatf("%0d groups loaded of %0d", loads, Groups));
    if (allowed) fetches++;
    else skips++;
  endtask

  // MAIN
  int seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    start        = 1'b0;
    entry_law    = '0;
    entry_select = '0;
    bank_allow   = '0;
    desc         = '0;
    reg_req      = 1'b0;
    reg_we       = 1'b0;
    reg_bank     = 1'b0;
    reg_addr     = '0;
    reg_wdata    = '0;
    #2 rst_ni = 1'b0;
    repeat (3) @(negedge clk);
    rst_ni = 1'b1;
    step();

    for (int law = 0; law < NLAW; law++) begin
      for (int group = 0; group < Groups; group++) write_row(law, group);
    end
    $display("txc fetch: %0d laws written", NLAW);

    // first and last law of each bank, every select, then random entries
    fetch_entry(0, 0, 2'b01);
    fetch_entry(BankLaws - 1, 15, 2'b11);
    fetch_entry(BankLaws, 5, 2'b10);
    fetch_entry(NLAW - 1, 10, 2'b11);
    fetch_entry(0, 0, 2'b10);
    fetch_entry(NLAW - 1, 0, 2'b01);
    fetch_entry(3, 0, 2'b00);
    for (int select = 0; select < 16; select++)
    fetch_entry($urandom_range(0, NLAW - 1), select, 2'b11);
    for (int i = 0; i < 300; i++) begin
      fetch_entry($urandom_range(0, NLAW - 1), $urandom_range(0, 15), 2'($urandom_range(0, 3)));
    end

    $display("txc fetch: %0d fetches, %0d skips, %0d register reads, %0d refused", fetches, skips,
             reg_reads, reg_refused);
    if (fetches == 0 || skips == 0 || reg_reads == 0 || reg_refused == 0) begin
      report("a directed case never occurred");
    end
    if (errors == 0) $display("txc fetch: PASSED");
    else $display("txc fetch: FAILED with %0d errors", errors);
    $finish;
  end

  initial begin
    wait (cyc == MaxCycles);
    $fatal(1, "txc fetch: no end after %0d cycles", MaxCycles);
  end

endmodule
