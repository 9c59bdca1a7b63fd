// Per-cycle sample of every port, taken at the rising edge that ends the cycle

typedef struct {
  bit          rst_n;
  logic        irq;
  logic [47:0] adc;
  logic [47:0] adc1;
  logic        rd_gate;
  logic [3:0]  zone_sel;
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0]  pstrb;
  logic        pready;
  logic [31:0] prdata;
  logic        pslverr;
  logic        tvalid;
  logic        tready;
  logic [63:0] tdata;
  logic [8:0]  tuser;
  logic [7:0]  tkeep;
  logic        tlast;
  logic [3:0]  tdest;
} ous_cycle_t;

// One stream beat as the packer writes it into the FIFO
typedef struct {
  bit [63:0] tdata;
  bit [8:0]  tuser;
  bit [7:0]  tkeep;
  bit        tlast;
  bit [3:0]  tdest;
  int        sector;
} ous_beat_t;

// Packer input of one cycle, the stream bus of the datapath model
typedef struct {
  bit [2:0]            cnt;
  bit [7:0] sample[7];
  bit                  bits[7];
  bit [OUS_SF_W-1:0]   sf;
  bit                  sync_found;
  bit                  sync_miss;
  bit                  acq_fail;
} ous_bus_t;

// Result of one APB transfer seen by the monitor
typedef struct {
  bit        write;
  bit [11:0] addr;
  bit [31:0] wdata;
  bit [3:0]  strb;
  bit [31:0] rdata;
  bit        slverr;
} ous_apb_xfer_t;

// Reader count of the top under test
`ifdef OUS_TB_2R
localparam int OUS_TB_READERS = 2;
`else
localparam int OUS_TB_READERS = 1;
`endif
