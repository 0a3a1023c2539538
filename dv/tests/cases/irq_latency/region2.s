        .org 0x10000
region2:
        add r1, r1, r2
        j region2
