// Crypto unit types

package clm_crypto_pkg;

  import clm_pkg::*;

  localparam int unsigned GROUP_SLOTS = 4;
  localparam int unsigned TIDS = 16;
  localparam int unsigned KEY_W = 256;
  localparam int unsigned BLOCK_W = 128;
  localparam int unsigned BLOCK_BYTES = 16;
  localparam int unsigned HDR_BEATS = 5;
  localparam int unsigned BLOCKS_W = MPDU_LEN_W - 3;
  localparam logic [7:0] SEC_EXT_IV = 8'h20;

  // Pairwise slots 2 x station + key ID, then the group slots
  function automatic int unsigned build_key_slots(input bit small_build);
    return 2 * build_stations(small_build) + GROUP_SLOTS;
  endfunction

  typedef enum logic {
    CIPHER_CCMP_128 = 1'b0,
    CIPHER_GCMP_256 = 1'b1
  } cipher_e;

  typedef enum logic [1:0] {
    CRY_OK          = 2'd0,
    CRY_MIC_FAIL    = 2'd1,
    CRY_NO_KEY      = 2'd2,
    CRY_KEY_CHANGED = 2'd3
  } cry_status_e;

  typedef enum logic [1:0] {
    REPLAY_PASS    = 2'd0,
    REPLAY_REPLAY  = 2'd1,
    REPLAY_KEY_OLD = 2'd2
  } replay_answer_e;

  // Frame information, valid with the first beat of a frame
  typedef struct packed {
    logic [KEY_SLOT_W-1:0] key_slot;
    logic [KEY_GEN_W-1:0]  key_gen;   // transmit: generation taken with the PN
    logic [1:0]            key_id;    // transmit: key ID of the security header
    logic [PN_W-1:0]       pn;
    logic [MPDU_LEN_W-1:0] length;    // data octets, MIC and security header excluded
  } cry_frame_t;

  // Input beat
  typedef struct packed {
    logic [63:0] data;
    logic [3:0]  bytes;   // valid octets from bit 0, 1 to 8
    logic        header;  // beat of the MAC header
    logic        last;
    cry_frame_t  frame;
  } cry_in_t;

  // Output beat
  typedef struct packed {
    logic [63:0]          data;
    logic [3:0]           bytes;
    logic                 header;
    logic                 last;
    cry_status_e          status;   // valid with last
    logic [KEY_GEN_W-1:0] key_gen;  // valid with last
  } cry_out_t;

  // Key slot as stored
  typedef struct packed {
    cipher_e          cipher;
    logic             spp_amsdu;
    logic [KEY_W-1:0] key;        // octet 0 in bits 7:0
  } key_entry_t;

  // Key read answer to an engine
  typedef struct packed {
    logic                 valid;
    logic [KEY_GEN_W-1:0] key_gen;
    key_entry_t           entry;
  } key_rsp_t;

  // Control word of a key slot write (TBL_KEY_CTRL)
  typedef struct packed {
    logic            valid;
    logic            spp_amsdu;
    cipher_e         cipher;
    logic [PN_W-1:0] tx_pn;
  } key_ctrl_t;

  // Slot state read back through the table window, the control word and the generation
  localparam int unsigned KEY_GEN_READ_W = 4;

  typedef struct packed {
    logic [KEY_GEN_READ_W-1:0] key_gen;
    logic                      valid;
    logic                      spp_amsdu;
    cipher_e                   cipher;
    logic [PN_W-1:0]           tx_pn;
  } key_read_t;

  // Take-PN answer
  typedef struct packed {
    logic                 valid;
    logic [KEY_GEN_W-1:0] key_gen;
    logic [PN_W-1:0]      pn;
  } pn_rsp_t;

  // Replay check request
  typedef struct packed {
    logic [KEY_SLOT_W-1:0] key_slot;
    logic [TID_W-1:0]      tid;
    logic [KEY_GEN_W-1:0]  key_gen;
    logic [PN_W-1:0]       pn;
  } replay_req_t;

  // Counter pipeline context of one frame
  typedef struct packed {
    cipher_e             cipher;
    logic [KEY_W-1:0]    key;     // AES byte order
    logic [BLOCK_W-1:0]  base;    // counter block with a zero count
    logic [BLOCKS_W-1:0] blocks;  // data blocks
  } ctr_ctx_t;

  // MAC pipeline context of one frame
  typedef struct packed {
    cipher_e             cipher;
    logic [KEY_W-1:0]    key;
    logic [BLOCK_W-1:0]  first;   // CCMP B0, GCMP length block
    logic [BLOCK_W-1:0]  aad_1;
    logic [BLOCK_W-1:0]  aad_2;
    logic [BLOCKS_W-1:0] blocks;
  } mac_ctx_t;

  // End-of-frame facts for the output stage
  typedef struct packed {
    cipher_e              cipher;
    cry_status_e          status;
    logic [KEY_GEN_W-1:0] key_gen;
    logic [BLOCK_W-1:0]   rx_mic;   // received MIC, AES byte order
  } finish_t;

  typedef enum logic [1:0] {
    ITEM_HEADER = 2'd0,
    ITEM_SEC    = 2'd1,
    ITEM_BLOCK  = 2'd2
  } item_kind_e;

  // Front end to output stage, in frame order
  typedef struct packed {
    item_kind_e         kind;
    cipher_e            cipher;
    logic [BLOCK_W-1:0] data;       // block in AES byte order, or a beat in bits 63:0
    logic [4:0]         bytes;      // 1 to 16
    logic               frame_end;
  } item_t;

  // Beat pair to AES byte order, octet 0 in bits 127:120
  function automatic logic [BLOCK_W-1:0] beats_to_block(input logic [127:0] beats);
    logic [BLOCK_W-1:0] block;
    for (int j = 0; j < BLOCK_BYTES; j++) begin
      block[BLOCK_W-1-8*j-:8] = beats[8*j+:8];
    end
    return block;
  endfunction

  function automatic logic [127:0] block_to_beats(input logic [BLOCK_W-1:0] block);
    logic [127:0] beats;
    for (int j = 0; j < BLOCK_BYTES; j++) begin
      beats[8*j+:8] = block[BLOCK_W-1-8*j-:8];
    end
    return beats;
  endfunction

  // Keep the first octets of a block
  function automatic logic [BLOCK_W-1:0] mask_block(input logic [BLOCK_W-1:0] block,
                                                    input logic [4:0] bytes);
    logic [BLOCK_W-1:0] out;
    for (int j = 0; j < BLOCK_BYTES; j++) begin
      out[BLOCK_W-1-8*j-:8] = (5'(j) < bytes) ? block[BLOCK_W-1-8*j-:8] : 8'h00;
    end
    return out;
  endfunction

  // Stored key to AES byte order, octet 0 in bits 255:248
  function automatic logic [KEY_W-1:0] key_to_aes(input logic [KEY_W-1:0] key);
    logic [KEY_W-1:0] out;
    for (int j = 0; j < KEY_W / 8; j++) begin
      out[KEY_W-1-8*j-:8] = key[8*j+:8];
    end
    return out;
  endfunction

endpackage
