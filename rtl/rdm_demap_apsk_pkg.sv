package rdm_demap_apsk_pkg;

  import rdm_pkg::*;

  localparam int RING_W = 16;
  localparam int RADIUS_W = 15;
  localparam int COORD_W = 15;
  localparam int THRESH_W = 32;
  localparam int QUAD_PTS = 8;
  localparam int COS_W = 16;

  // ring ratios, UQ4.12, clamped to 1.0 up to 8.0 less one lsb
  localparam logic [RING_W-1:0] RING_MIN = 16'h1000;
  localparam logic [RING_W-1:0] RING_MAX = 16'h7fff;

  // inner ring radii of the apsk constellations, unit amplitude 4096
  localparam logic [14:0] INNER_16APSK = 15'd1792;
  localparam logic [14:0] INNER_32APSK = 15'd1184;

  // round(2^15 cos(angle))
  localparam logic [COS_W-1:0] COS_PI_4 = 16'd23170;
  localparam logic [COS_W-1:0] COS_PI_8 = 16'd30274;
  localparam logic [COS_W-1:0] SIN_PI_8 = 16'd12540;
  localparam logic [COS_W-1:0] COS_PI_12 = 16'd31651;
  localparam logic [COS_W-1:0] SIN_PI_12 = 16'd8481;
  localparam logic [COS_W-1:0] COS_PI_16 = 16'd32138;
  localparam logic [COS_W-1:0] SIN_PI_16 = 16'd6393;
  localparam logic [COS_W-1:0] COS_3PI_16 = 16'd27246;
  localparam logic [COS_W-1:0] SIN_3PI_16 = 16'd18205;
  localparam logic [COS_W-1:0] COS_PI_6 = 16'd28378;
  localparam logic [COS_W-1:0] SIN_PI_6 = 16'd16384;

  // fixed points of the psk constellations
  localparam logic [COORD_W-1:0] QPSK_COORD = 15'd2896;
  localparam logic [COORD_W-1:0] PSK8_NEAR = 15'd3784;
  localparam logic [COORD_W-1:0] PSK8_FAR = 15'd1568;

  // first-quadrant point, the label is its index in the quadrant
  typedef struct packed {
    logic [COORD_W-1:0] x;
    logic [COORD_W-1:0] y;
  } point_t;

  typedef point_t [QUAD_PTS-1:0] quad_t;

  // first-quadrant points and ring thresholds of the programmed constellations
  typedef struct packed {
    quad_t               apsk16;
    quad_t               apsk32;
    logic [THRESH_W-1:0] inner16;
    logic [THRESH_W-1:0] inner32;
    logic [THRESH_W-1:0] outer32;
  } table_t;

  function automatic logic [RING_W-1:0] ring_clamp(input logic [RING_W-1:0] ring);
    if (ring < RING_MIN) return RING_MIN;
    if (ring > RING_MAX) return RING_MAX;
    return ring;
  endfunction

  // floor((inner ring ratio + 2^11) / 2^12), at most 14336
  function automatic logic [RADIUS_W-1:0] radius(input logic [RADIUS_W-1:0] inner,
                                                 input logic [RING_W-1:0] ring);
    logic [RADIUS_W+RING_W-1:0] product;
    product = (RADIUS_W + RING_W)'(inner) * (RADIUS_W + RING_W)'(ring) + 31'd2048;
    return RADIUS_W'(product >> 12);
  endfunction

  // floor((r c + 2^14) / 2^15)
  function automatic logic [COORD_W-1:0] coord(input logic [RADIUS_W-1:0] r,
                                               input logic [COS_W-1:0] c);
    logic [RADIUS_W+COS_W-1:0] product;
    product = (RADIUS_W + COS_W)'(r) * (RADIUS_W + COS_W)'(c) + 30'd16384;
    return COORD_W'(product >> 15);
  endfunction

  function automatic point_t polar(input logic [RADIUS_W-1:0] r, input logic [COS_W-1:0] c,
                                   input logic [COS_W-1:0] s);
    point_t p;
    p.x = coord(r, c);
    p.y = coord(r, s);
    return p;
  endfunction

  // (a + b)^2 of two radii
  function automatic logic [THRESH_W-1:0] threshold(input logic [RADIUS_W-1:0] a,
                                                    input logic [RADIUS_W-1:0] b);
    logic [RADIUS_W:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return THRESH_W'(sum) * THRESH_W'(sum);
  endfunction

  // radii from the clamped ring ratios
  typedef struct packed {
    logic [RADIUS_W-1:0] mid16;
    logic [RADIUS_W-1:0] mid32;
    logic [RADIUS_W-1:0] out32;
  } radii_t;

  function automatic radii_t radii(input logic [RING_W-1:0] ring1, input logic [RING_W-1:0] ring2);
    radii_t r;
    r.mid16 = radius(INNER_16APSK, ring_clamp(ring1));
    r.mid32 = radius(INNER_32APSK, ring_clamp(ring1));
    r.out32 = radius(INNER_32APSK, ring_clamp(ring2));
    return r;
  endfunction

  function automatic table_t points(input radii_t r);
    table_t t;
    localparam logic [RADIUS_W-1:0] In16 = INNER_16APSK;
    localparam logic [RADIUS_W-1:0] In32 = INNER_32APSK;

    // 16apsk labels b2 b3
    t.apsk16[0] = polar(r.mid16, COS_PI_4, COS_PI_4);
    t.apsk16[1] = polar(r.mid16, COS_PI_12, SIN_PI_12);
    t.apsk16[2] = polar(r.mid16, SIN_PI_12, COS_PI_12);
    t.apsk16[3] = polar(In16, COS_PI_4, COS_PI_4);
    t.apsk16[4] = t.apsk16[3];
    t.apsk16[5] = t.apsk16[3];
    t.apsk16[6] = t.apsk16[3];
    t.apsk16[7] = t.apsk16[3];

    // 32apsk labels b2 b3 b4
    t.apsk32[0] = polar(r.out32, COS_PI_16, SIN_PI_16);
    t.apsk32[1] = polar(r.out32, COS_3PI_16, SIN_3PI_16);
    t.apsk32[2] = polar(r.out32, SIN_PI_16, COS_PI_16);
    t.apsk32[3] = polar(r.out32, SIN_3PI_16, COS_3PI_16);
    t.apsk32[4] = polar(r.mid32, COS_PI_12, SIN_PI_12);
    t.apsk32[5] = polar(r.mid32, COS_PI_4, COS_PI_4);
    t.apsk32[6] = polar(In32, COS_PI_4, COS_PI_4);
    t.apsk32[7] = polar(r.mid32, SIN_PI_12, COS_PI_12);

    t.inner16   = threshold(In16, r.mid16);
    t.inner32   = threshold(In32, r.mid32);
    t.outer32   = threshold(r.mid32, r.out32);
    return t;
  endfunction

endpackage
