// packet life cycle
typedef enum int {
  PKT_WAIT_VERDICT,
  PKT_WAIT_ADDRESS,
  PKT_QUEUED,
  PKT_STARTED,
  PKT_EVICTED,
  PKT_DROPPED,
  PKT_LOST
} packet_state_e;

// address ownership
typedef enum int {
  CELL_FREE,
  CELL_IN_FLIGHT,
  CELL_QUEUED,
  CELL_READING
} cell_state_e;

class sbm_packet;
  int id;
  int pipe;
  int port;
  int cls;
  int queue;
  int length;
  int cells;
  bit malformed;
  int code;
  int victim_port;
  int victim_class;
  int handshake_cycle;
  int verdict_cycle;
  int commit_cycle;
  bit passed;
  int addresses[$];
  packet_state_e state;

  function new(int id, int pipe, int port, int cls, int length, int cycle);
    this.id = id;
    this.pipe = pipe;
    this.port = port;
    this.cls = cls;
    this.queue = port * 8 + cls;
    this.length = length;
    this.cells = (length + 127) / 128;
    this.malformed = (length == 0) || (length > 9216);
    this.handshake_cycle = cycle;
    this.code = -1;
    this.commit_cycle = -1;
    this.passed = 0;
    this.state = PKT_WAIT_VERDICT;
  endfunction
endclass

// one descriptor to offer
typedef struct {
  int port;
  int cls;
  int length;
} descriptor_t;

// address read scheduled after a dequeue beat
typedef struct {
  int due;
  int address;
  int packet_id;
  int index;
} cell_read_t;

// occupancy register read, checked once the model has caught up
typedef struct {
  int cycle;
  int address;
  int unsigned value;
} register_read_t;
