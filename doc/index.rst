==========
Matera-VPU
==========

Matera-VPU is a RISC-V V 1.0 plus Zvfh vector unit with VLEN 512, four 64-bit
lanes and up to eight instructions in flight. It sits beside one RV64 core.
The specification is in five documents:

* Matera-VPU port interface (``interface.rst``), what is seen at the ports
  and in the CSRs;
* Matera-VPU architecture (``architecture.rst``), the units, channels and
  rules inside;
* Protocol models (``protocol_model.rst``), the model-checked commit, kill
  and memory-ordering protocol and the rules it forced;
* Design review (``design_review.rst``), the faults found in the plan and
  their fixes;
* Verification plan (``verification.rst``), the model, tests and cover
  points.
