${MR_ROOT}/rtl/mr_packer.v
