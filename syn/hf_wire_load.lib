/* =============================================================================
 * hf_wire_load.lib : net load estimate for timing before placement
 * =============================================================================
 *
 * Lengths are in um. A net is taken as 4 um for one reader plus 2 um for each
 * further reader, which is a loose bound for cells placed near each other on
 * the 0.27 um rows. Capacitance and resistance per um are those of the
 * platform's signal wire (0.173 fF/um, 0.0323 kohm/um).
 */
library (hf_wire_load) {
  delay_model              : table_lookup;
  time_unit                : "1ps";
  voltage_unit             : "1V";
  current_unit             : "1mA";
  pulling_resistance_unit  : "1kohm";
  capacitive_load_unit (1, ff);

  wire_load ("hf_estimate") {
    capacitance : 0.173;
    resistance  : 0.0323;
    area        : 0;
    slope       : 2.0;
    fanout_length (1,   4.0);
    fanout_length (2,   6.0);
    fanout_length (4,  10.0);
    fanout_length (8,  18.0);
    fanout_length (16, 34.0);
    fanout_length (32, 66.0);
  }
}
