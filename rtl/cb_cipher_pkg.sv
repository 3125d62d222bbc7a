// Types shared by cb_cipher and its units.
package cb_cipher_pkg;

  localparam int unsigned NumPaths = 2;
  localparam int unsigned PathA = 0;  // current key, refill blocks during a rekey
  localparam int unsigned PathB = 1;  // next key during a rekey, refill blocks otherwise
  localparam int unsigned Rounds = cb_pkg::CipherStages - 1;
  localparam int unsigned NumGens = 2;  // random key generations
  localparam int unsigned StreamW = $clog2(cb_pkg::NumStreams);

  typedef logic [StreamW-1:0] stream_t;

  typedef enum logic [1:0] {
    KeyCurrent = 2'd0,
    KeyNext    = 2'd1,
    KeyRand    = 2'd2
  } key_sel_e;

  // Schedule that a stage takes its round key from
  typedef struct packed {
    key_sel_e key_sel;
    logic     rand_gen;
  } round_key_sel_t;

  // Counter block leaving a datapath at C11
  typedef struct packed {
    logic    valid;
    stream_t stream;
    logic    rand_gen;
  } rand_out_t;

endpackage
