// Baud instants taken at the interpolator output for the target bench

package ous_instant_pkg;

  typedef struct {
    int unsigned baud;
    int unsigned sample;
    int unsigned lane;
    int unsigned mu;
    int unsigned epoch;
    bit track;
    bit hold;
    int unsigned step;
  } instant_t;

  instant_t log[$];

endpackage
