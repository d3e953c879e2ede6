// ============================================================================
// kr_tb_pkg.sv : vector types and file helpers for testbenches
// ============================================================================

package kr_tb_pkg;

  // ==========================================================================
  // Vector files
  // ==========================================================================

  // Reads the next line of a vector file into values, one field per letter
  // of kinds: d for decimal, h for hex. Returns 0 at the end of the file.
  function automatic bit read_fields(input int fd, input string kinds, output int values[$]);
    int value;

    values = {};
    for (int field = 0; field < kinds.len(); field++) begin
      if (kinds[field] == "h") begin
        if ($fscanf(fd, "%h", value) != 1) return 1'b0;
      end else begin
        if ($fscanf(fd, "%d", value) != 1) return 1'b0;
      end
      values.push_back(value);
    end
    return 1'b1;
  endfunction

  // ==========================================================================
  // Angle FFT outputs
  // ==========================================================================

  // Point record as the vector files list it
  typedef struct {
    int range;
    int doppler;
    int azimuth;
    int elevation;
    int snr;
    int flags;
    int det_index;
    int src_index;
    int num_src;
    int eof;
  } record_t;

  // Refinement request beat as the vector files list it
  typedef struct {
    int re;
    int im;
    int elem;
    int dop;
    int exp;
    int last;
    int az_fft;
    int el_fft;
    int snr;
    int det_index;
    int rbin;
    int dbin;
  } beat_t;

  function automatic record_t record_of(input kr_pkg::pc_item_t pc);
    return
    '{
        int'(pc.rec.range),
        int'($signed(pc.rec.doppler)),
        int'($signed(pc.rec.azimuth)),
        int'($signed(pc.rec.elevation)),
        int'($signed(pc.rec.snr)),
        int'(pc.rec.flags),
        int'(pc.rec.det_index),
        int'(pc.rec.src_index),
        int'(pc.rec.num_src),
        int'(pc.eof)
    }
    ;
  endfunction

  function automatic beat_t beat_of(input kr_pkg::refine_smp_t beat);
    return
    '{
        int'(beat.re),
        int'(beat.im),
        int'(beat.elem),
        int'(beat.dop),
        int'(beat.exp),
        int'(beat.last),
        int'(beat.az_fft),
        int'(beat.el_fft),
        int'(beat.snr),
        int'(beat.det.index),
        int'(beat.det.rbin),
        int'(beat.det.dbin)
    }
    ;
  endfunction

  function automatic bit read_record(input int fd, output record_t record);
    int v[$];
    if (!read_fields(fd, "dddddddddd", v)) return 1'b0;
    record = '{v[0], v[1], v[2], v[3], v[4], v[5], v[6], v[7], v[8], v[9]};
    return 1'b1;
  endfunction

  function automatic bit read_beat(input int fd, output beat_t beat);
    int v[$];
    if (!read_fields(fd, "dddddddddddd", v)) return 1'b0;
    beat = '{v[0], v[1], v[2], v[3], v[4], v[5], v[6], v[7], v[8], v[9], v[10], v[11]};
    return 1'b1;
  endfunction

endpackage
