// Reference model and invariant checks

package aqf_ref_pkg;
`include "aqf_ref_model.sv"
`include "aqf_invariants.sv"
endpackage
