typedef enum int {
  BCP_EVENT_PAIR,
  BCP_EVENT_SCATTER,
  BCP_EVENT_RANDOM,
  BCP_EVENT_BURST
} bcp_event_kind_t;

// What was emitted, for scenario checks. A multiple is a pair or scatter
// with a third single.
typedef struct {
  bcp_event_kind_t kind;
  int unsigned     count;
  bcp_single_t     first;
  bcp_single_t     second;
  bcp_single_t     third;
  real             x;
  real             y;
  real             z;
} bcp_gen_event_t;

typedef struct {
  int              module_id;
  longint unsigned first;
  longint unsigned last;
  real             rate;
} bcp_gen_burst_t;

// Annihilations in a brain phantom inside a 384-crystal, 16-ring scanner.
// Transaxial index k = module * 16 + column sits at angle 2 pi (k + 0.5) / 384.
class bcp_singles_gen;
  localparam real PI = 3.14159265358979;
  localparam real LIGHT_MM_PER_NS = 299.792458;

  // scanner
  real ring_radius = 160.0;
  real fov_radius = 125.0;
  int unsigned transaxial = 384;
  int unsigned rings = 16;
  real axial_pitch = 2.0 * PI * 160.0 / 384.0;
  real max_slope = 0.3;

  // traffic
  real singles_rate = 4.0e6;
  int unsigned random_percent = 20;
  int unsigned scatter_percent = 15;
  int unsigned multiple_percent = 5;
  int unsigned compton_percent = 20;
  real multiple_window = 262.0;
  int unsigned scatter_shift_max = 40;
  real ctr_ps = 250.0;
  real peak_counts = 2000.0;
  real energy_resolution = 0.12;
  longint unsigned time_base = 0;
  bit keep_events = 1;

  // output, per module in time order
  bcp_single_t singles[BCP_LANES][$];
  bcp_gen_event_t events[$];
  int unsigned singles_made;
  int unsigned pairs_made;
  int unsigned scatters_made;
  int unsigned randoms_made;
  int unsigned multiples_made;
  int unsigned burst_singles_made;

  protected bcp_gen_burst_t bursts[$];

  function void add_burst(int module_id, longint unsigned first, longint unsigned last, real rate);
    bursts.push_back('{module_id, first, last, rate});
  endfunction

  function void clear();
    foreach (singles[m]) singles[m].delete();
    events.delete();
  endfunction

  function int unsigned pending();
    int unsigned total;
    total = 0;
    foreach (singles[m]) total += singles[m].size();
    return total;
  endfunction

  function real lsb_per_mm();
    return 1.0 / (LIGHT_MM_PER_NS * BCP_CLK_PERIOD / real'(BCP_FINE_PER_TICK));
  endfunction

  // Fills the module queues with every event emitted in the cycles
  // [first, last) and keeps each queue in time order.
  function void build_span(longint unsigned first, longint unsigned last);
    real per_event;
    real mean_gap;
    real t;
    real end_time;

    per_event = real'(random_percent) / 100.0 +
        (1.0 - real'(random_percent) / 100.0) * (2.0 + real'(multiple_percent) / 100.0);
    end_time = real'(time_base + last) * BCP_FINE_PER_TICK;
    if (singles_rate > 0.0) begin
      mean_gap = 1.0e9 / BCP_CLK_PERIOD * BCP_FINE_PER_TICK * per_event / singles_rate;
      t = real'(time_base + first) * BCP_FINE_PER_TICK + bcp_exponential(mean_gap);
      while (t < end_time) begin
        if (bcp_chance(random_percent)) emit_random(t, BCP_EVENT_RANDOM);
        else emit_pair(t);
        t += bcp_exponential(mean_gap);
      end
    end

    foreach (bursts[i]) begin
      longint unsigned from;
      longint unsigned upto;
      from = bursts[i].first > first ? bursts[i].first : first;
      upto = bursts[i].last < last ? bursts[i].last : last;
      if (from >= upto || bursts[i].rate <= 0.0) continue;
      mean_gap = 1.0e9 / BCP_CLK_PERIOD * BCP_FINE_PER_TICK / bursts[i].rate;
      t = real'(time_base + from) * BCP_FINE_PER_TICK + bcp_exponential(mean_gap);
      while (t < real'(time_base + upto) * BCP_FINE_PER_TICK) begin
        emit_burst_single(bursts[i].module_id, t);
        t += bcp_exponential(mean_gap);
      end
    end

    foreach (singles[m]) singles[m].sort(single) with (single.time50);
  endfunction

  // photopeak with energy resolution, or the Compton continuum below 341 keV
  function logic [11:0] energy(bit scattered = 0);
    real kev;
    if (scattered) kev = 340.0 + 170.0 * bcp_uniform();
    else if (bcp_chance(compton_percent)) kev = 50.0 + 290.0 * bcp_uniform();
    else kev = 511.0;
    kev = kev * (1.0 + bcp_gauss() * energy_resolution / 2.355);
    return clamp_energy(kev * peak_counts / 511.0);
  endfunction

  protected function logic [11:0] clamp_energy(real counts);
    if (counts < 0.0) return 12'd0;
    if (counts > 4095.0) return 12'd4095;
    return 12'($rtoi(counts));
  endfunction

  protected function bcp_single_t make_single(int unsigned index, int unsigned ring, real t,
                                              logic [11:0] value);
    bcp_single_t single;
    longint unsigned stamp;
    stamp = t < 0.0 ? 0 : longint'($floor(t));
    single.time50 = 50'(stamp);
    single.module_id = 5'(index / 16);
    single.crystal = 8'(ring * 16 + index % 16);
    single.energy = value;
    return single;
  endfunction

  protected function void push(bcp_single_t single);
    singles[single.module_id].push_back(single);
    singles_made++;
  endfunction

  protected function real jitter();
    return bcp_gauss() * ctr_ps / 2.355 / $sqrt(2.0) / (BCP_CLK_PERIOD * 1000.0 / BCP_FINE_PER_TICK);
  endfunction

  // crystal hit where a ray from (x, y, z) along u leaves the ring, or 0 if
  // it escapes axially
  protected function bit hit(real x, real y, real z, real ux, real uy, real uz, bit forward,
                             output int unsigned index, output int unsigned ring,
                             output real distance);
    real a;
    real b;
    real c;
    real s;
    real hx;
    real hy;
    real hz;
    real angle;
    real axial;
    a = ux * ux + uy * uy;
    b = 2.0 * (x * ux + y * uy);
    c = x * x + y * y - ring_radius * ring_radius;
    s = (-b + (forward ? 1.0 : -1.0) * $sqrt(b * b - 4.0 * a * c)) / (2.0 * a);
    hx = x + s * ux;
    hy = y + s * uy;
    hz = z + s * uz;
    axial = hz + 0.5 * rings * axial_pitch;
    if (axial < 0.0 || axial >= rings * axial_pitch) return 0;
    angle = $atan2(hy, hx);
    if (angle < 0.0) angle += 2.0 * PI;
    index = $rtoi(angle / (2.0 * PI) * transaxial) % transaxial;
    ring = $rtoi(axial / axial_pitch);
    distance = s < 0.0 ? -s : s;
    return 1;
  endfunction

  protected function void emit_pair(real t);
    bcp_gen_event_t record;
    real x;
    real y;
    real z;
    real radius;
    real phi;
    real ux;
    real uy;
    real uz;
    int unsigned index[2];
    int unsigned ring[2];
    real distance[2];
    bcp_single_t photon[2];

    // a source point and a line through it that both ends detect
    forever begin
      radius = fov_radius * $sqrt(bcp_uniform());
      phi = 2.0 * PI * bcp_uniform();
      x = radius * $cos(phi);
      y = radius * $sin(phi);
      z = (bcp_uniform() - 0.5) * rings * axial_pitch;
      phi = 2.0 * PI * bcp_uniform();
      uz = (2.0 * bcp_uniform() - 1.0) * max_slope;
      ux = $sqrt(1.0 - uz * uz) * $cos(phi);
      uy = $sqrt(1.0 - uz * uz) * $sin(phi);
      if (hit(x, y, z, ux, uy, uz, 1, index[0], ring[0], distance[0]) &&
          hit(x, y, z, ux, uy, uz, 0, index[1], ring[1], distance[1]))
        break;
    end

    record.kind = BCP_EVENT_PAIR;
    record.x = x;
    record.y = y;
    record.z = z;
    for (int i = 0; i < 2; i++)
      photon[i] = make_single(index[i], ring[i], t + distance[i] * lsb_per_mm() + jitter(),
                              energy());

    // a scatter moves one photon to another crystal with less energy
    if (bcp_chance(scatter_percent)) begin
      int side;
      int shift;
      int moved_ring;
      side = $urandom_range(1, 0);
      shift = $urandom_range(scatter_shift_max, 1) * ($urandom_range(1, 0) != 0 ? 1 : -1);
      moved_ring = int'(ring[side]) + $urandom_range(2, 0) - 1;
      if (moved_ring < 0) moved_ring = 0;
      if (moved_ring >= int'(rings)) moved_ring = rings - 1;
      photon[side] = make_single((int'(index[side]) + shift + transaxial) % transaxial, moved_ring,
                                 t + distance[side] * lsb_per_mm() + jitter() +
                                     30.0 * bcp_uniform(), energy(1));
      record.kind = BCP_EVENT_SCATTER;
      scatters_made++;
    end

    push(photon[0]);
    push(photon[1]);
    record.count = 2;
    record.first = photon[0];
    record.second = photon[1];
    pairs_made++;

    if (bcp_chance(multiple_percent)) begin
      record.third = make_single($urandom_range(transaxial - 1, 0), $urandom_range(rings - 1, 0),
                                 t + multiple_window * bcp_uniform(), energy());
      push(record.third);
      record.count = 3;
      multiples_made++;
    end
    if (keep_events) events.push_back(record);
  endfunction

  protected function void emit_random(real t, bcp_event_kind_t kind);
    bcp_gen_event_t record;
    record.kind = kind;
    record.count = 1;
    record.first = make_single($urandom_range(transaxial - 1, 0), $urandom_range(rings - 1, 0), t,
                               energy());
    push(record.first);
    randoms_made++;
    if (keep_events) events.push_back(record);
  endfunction

  protected function void emit_burst_single(int module_id, real t);
    bcp_gen_event_t record;
    record.kind = BCP_EVENT_BURST;
    record.count = 1;
    record.first = make_single(module_id * 16 + $urandom_range(15, 0), $urandom_range(rings - 1, 0),
                               t, energy());
    push(record.first);
    burst_singles_made++;
    if (keep_events) events.push_back(record);
  endfunction

  function string summary();
    return $sformatf("%0d singles: %0d pairs (%0d scatters, %0d multiples), %0d randoms, %0d burst",
                     singles_made, pairs_made, scatters_made, multiples_made, randoms_made,
                     burst_singles_made);
  endfunction
endclass
