        .org 0x18000
region3:
        add r1, r1, r2
        j region3
