// Crypto tests: key table writes

localparam int unsigned KEYS_KEY_SLOTS = 2 * STATIONS + 4;
localparam int unsigned KEYS_KEY_HALF = 512;

typedef struct {
  int unsigned  slot;
  logic [255:0] key;
  logic [47:0]  tx_pn;
  logic         cipher;
  logic         spp_amsdu;
  logic         valid;
  logic [3:0]   key_gen;
} keys_slot_t;

// Write a key slot whole: two key halves, then the control word
task automatic keys_write_slot(input keys_slot_t entry);
  table_write(TBL_KEY, entry.slot, {128'(entry.key[127:0])});
  table_write(TBL_KEY, KEYS_KEY_HALF + entry.slot, {128'(entry.key[255:128])});
  table_write(TBL_KEY_CTRL, entry.slot,
              128'({entry.valid, entry.spp_amsdu, entry.cipher, entry.tx_pn}));
endtask

// Send a window command and return the status once it has ended
task automatic keys_command(input table_e table_id, input int unsigned index,
                                input logic [31:0] command, output logic [31:0] status);
  int unsigned polls;
  reg_write(REG_TBL_TABLE, 32'(table_id));
  reg_write(REG_TBL_INDEX, 32'(index));
  reg_write(REG_TBL_CMD, command);
  polls = 0;
  do begin
    reg_read(REG_TBL_STATUS, status);
    if (++polls > 1000) begin
      fail($sformatf("table %s entry %0d command never ended", table_id.name(), index));
      finish_test();
    end
  end while (status[0]);
endtask

// Read a slot's state back through the window and compare it with what the host wrote. The
// key itself cannot be read, and a slot never written has no defined PN.
task automatic keys_check_slot(input keys_slot_t entry, input string what);
  logic [127:0] data;
  table_read(TBL_KEY_CTRL, entry.slot, data);
  expect_equal($sformatf("%s: slot %0d valid", what, entry.slot), 64'(data[50]),
               64'(entry.valid));
  expect_equal($sformatf("%s: slot %0d generation", what, entry.slot), 64'(data[54:51]),
               64'(entry.key_gen));
  expect_equal($sformatf("%s: slot %0d reserved bits", what, entry.slot), 64'(data[127:55]),
               64'd0);
  if (entry.key_gen == 4'd0) return;
  expect_equal($sformatf("%s: slot %0d cipher", what, entry.slot), 64'(data[48]),
               64'(entry.cipher));
  expect_equal($sformatf("%s: slot %0d SPP A-MSDU", what, entry.slot), 64'(data[49]),
               64'(entry.spp_amsdu));
  expect_equal($sformatf("%s: slot %0d transmit PN", what, entry.slot), 64'(data[47:0]),
               64'(entry.tx_pn));
endtask

task automatic test_key_write();
  keys_slot_t slots[$];
  keys_slot_t entry;
  logic [31:0] status;
  int unsigned picks[4];

  apply_reset($urandom_range(40, 8));

  // First pairwise slot, last pairwise slot (key ID 1) and two group slots
  picks = '{2, 2 * STATIONS - 1, 2 * STATIONS, KEYS_KEY_SLOTS - 1};
  progress($sformatf("writing key slots %0d, %0d, %0d and %0d of %0d", picks[0], picks[1],
                     picks[2], picks[3], KEYS_KEY_SLOTS));
  foreach (picks[i]) begin
    entry.slot = picks[i];
    entry.key = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    entry.tx_pn = {$urandom, $urandom};
    entry.cipher = i[0];
    entry.spp_amsdu = i[1];
    entry.valid = 1'b1;
    entry.key_gen = 4'd1;
    keys_write_slot(entry);
    slots.push_back(entry);
  end
  foreach (slots[i]) keys_check_slot(slots[i], "first write");

  // Untouched neighbours stay invalid at generation zero
  entry = slots[0];
  entry.slot = 3;
  entry.valid = 1'b0;
  entry.key_gen = 4'd0;
  keys_check_slot(entry, "neighbour");

  // Rekey the first slot, then take it out of use
  progress("rekeying slot 2 and then writing it invalid");
  slots[0].key = {$urandom, $urandom, $urandom, $urandom, 128'd0};
  slots[0].cipher = 1'b0;
  slots[0].tx_pn = 48'd1;
  slots[0].key_gen = 4'd2;
  keys_write_slot(slots[0]);
  keys_check_slot(slots[0], "rekey");
  slots[0].valid = 1'b0;
  slots[0].key_gen = 4'd3;
  keys_write_slot(slots[0]);
  keys_check_slot(slots[0], "invalidate");

  // The generation is modulo 16
  progress("stepping the generation of the last group slot past 15");
  for (int i = 0; i < 15; i++) begin
    slots[3].tx_pn = 48'(i);
    slots[3].key_gen = slots[3].key_gen + 4'd1;
    table_write(TBL_KEY_CTRL, slots[3].slot,
                128'({slots[3].valid, slots[3].spp_amsdu, slots[3].cipher, slots[3].tx_pn}));
  end
  keys_check_slot(slots[3], "sixteen writes");

  // Key half reads and slots outside the build are refused and change nothing
  progress("refused key table commands");
  keys_command(TBL_KEY, slots[1].slot, 32'h2, status);
  expect_equal("key half read status", 64'(status[2:0]), 64'(3'b100));
  keys_command(TBL_KEY_CTRL, KEYS_KEY_SLOTS, 32'h1, status);
  expect_equal("key slot outside the build status", 64'(status[2:0]), 64'(3'b100));
  foreach (slots[i]) keys_check_slot(slots[i], "after refused commands");

  // Reset clears every slot
  progress("reset clears the key cache");
  apply_reset($urandom_range(40, 8));
  repeat (4) @(posedge clk);
  foreach (slots[i]) begin
    slots[i].valid = 1'b0;
    slots[i].key_gen = 4'd0;
    keys_check_slot(slots[i], "after reset");
  end

  // Write a slot again once the window opens after reset
  entry = slots[1];
  entry.valid = 1'b1;
  entry.key_gen = 4'd1;
  keys_write_slot(entry);
  keys_check_slot(entry, "first write after reset");
endtask
