# Block the fourth metal layer over each memory macro

# The register file abstracts leave the fourth layer free for 0.1 um inside
# their side edges, where their own power rails begin 0.048 um in. The
# router then runs wires into that strip and leaves spacing violations at
# the rail ends that it cannot clear. The blockage is widened to the whole
# macro, as the RAM abstracts of the platform have it, so that the pins are
# reached from outside the macro only.
set tech [ord::get_db_tech]
set layer [$tech findLayer M4]
foreach library [[ord::get_db] getLibs] {
    foreach master [$library getMasters] {
        if {![$master isBlock]} {
            continue
        }
        set covered 0
        foreach box [$master getObstructions] {
            if {[$box getTechLayer] eq $layer && [$box xMin] <= 0 && [$box yMin] <= 0
                && [$box xMax] >= [$master getWidth] && [$box yMax] >= [$master getHeight]} {
                set covered 1
            }
        }
        if {!$covered} {
            odb::dbBox_create $master $layer 0 0 [$master getWidth] [$master getHeight]
            puts "blocked [$layer getName] over the whole of [$master getName]"
        }
    }
}
