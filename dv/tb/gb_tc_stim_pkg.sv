// Telecommand streams as the data bits of an ADC stimulus generator
package gb_tc_stim_pkg;
  import "DPI-C" function void gbt_stim_source(chandle stim, int stream);
  import "DPI-C" function int gbt_stim_check(int stream, int sf, int symbols);
endpackage
